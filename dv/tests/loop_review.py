#!/usr/bin/env python3
"""Closed-loop review cases of the iteration budget, the solver readback, the verify steadiness and the verify compare."""
import math
import sys

import numpy as np

import loop
import loop_cases as lc
import loop_guard as lg
import loop_irq as li
import loop_loading as ll
import loop_reset as lr
import loop_settings as ls
import loop_steady as st
import loop_verify as lv
from cases_header import load_header
from loop_irq import wait_step
from loop_loading import db
from loop_outcomes import mem_addr

am = lc.am
H = load_header()
MAX32 = 0xFFFFFFFF

BUSY_STEP = H.SBD_SEQ_STATUS_BUSY | H.SBD_SEQ_STATUS_STEP_MASK
FAILURES = H.SBD_IRQ_SKIPPED | H.SBD_IRQ_PIVOT_FAIL | H.SBD_IRQ_ALIGN_FAIL
ROLLED = H.SBD_IRQ_ITER_DONE | H.SBD_IRQ_ROLLBACK
# Steps 8 to 11 have bit 3 set and verify before (7) has not. The skip field is in the
# mask because a skipped try can pass through decide between two polls.
PAST_VERIFY_BEFORE = 0x8 | H.SBD_SEQ_STATUS_SKIP_MASK


def engine_bits(regs):
    return regs["irq"] & li.ENGINE


# Iteration budget

BUDGET_KEEP_CHAIN = 2
BUDGET_ROLL_CHAIN = 1
BUDGET_SPACING = 5 * loop.PERIOD
BUDGET_RUNS = (("keep", BUDGET_KEEP_CHAIN), ("roll", BUDGET_ROLL_CHAIN),
               ("threshold", BUDGET_KEEP_CHAIN))


def budget_script():
    """Iterations at the reset settings with every refinement step run, one whose new tables
    equal the ones in use and one with worse tables that the compare rolls back, then the
    first one again at the reset REFINE_THRESHOLD."""
    script = lg.wrong_tables_script(BUDGET_ROLL_CHAIN)
    lr.prepare_chain(script, BUDGET_KEEP_CHAIN, st.after_coefficients())
    script.write(H.SBD_REG_REFINE, H.SBD_RST_REFINE)
    # No early exit, so the refinement takes all its steps
    script.write(H.SBD_REG_REFINE_THRESHOLD, 0)
    first = (script.cycle + 4096) & ~15
    for index, (tag, chain) in enumerate(BUDGET_RUNS):
        # The compressed tables can read as unsteady after the commit, which rolls back
        # before the compare, so the check is off for the iteration that must compare
        script.write(H.SBD_REG_STEADY_RHO, 0 if tag == "roll" else H.SBD_RST_STEADY_RHO)
        # The last run again with the reset threshold, which may end the refinement early
        if tag == "threshold":
            script.write(H.SBD_REG_REFINE_THRESHOLD, H.SBD_RST_REFINE_THRESHOLD)
        for addr in li.DISCARDS.values():
            script.write(addr, 0)
        script.write(H.SBD_REG_IRQ_STATUS, MAX32)
        script.write(H.SBD_REG_IRQ_ENABLE, H.SBD_IRQ_ITER_DONE)
        script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_SINGLE | chain << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
        lc.align_to_beat(script, first + index * BUDGET_SPACING, (tag, "aligned"),
                         2 * BUDGET_SPACING)
        script.read(H.SBD_REG_BEAT_COUNT, label=(tag, "start"))
        script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
        li.finish(script, tag, chain)
        script.read(H.SBD_REG_IRQ_STATUS, label=(tag, "irq"))
        for memory in (H.SBD_MEM_COEF, H.SBD_MEM_PREV, H.SBD_MEM_PENDING):
            lc.read_memory(script, chain, memory, 2 * am.COLUMNS, tag)
    return script


def check_budget(groups, check, folder):
    saved = groups["keep"]["regs"]["iter_cycles"] - groups["threshold"]["regs"]["iter_cycles"]
    print(f"  info threshold: the reset REFINE_THRESHOLD saves {saved} cycles of the iteration")
    rises = [cycle for cycle, level in lc.irq_changes(folder) if level == 1]
    _, wrong = lg.bypass_coefficients()
    # MU is zero, so the pending vector is the current one, and a rollback restores it too
    for tag, coef_kept in (("keep", st.after_coefficients()), ("roll", wrong),
                           ("threshold", st.after_coefficients())):
        group = groups[tag]
        regs = group["regs"]
        bits = engine_bits(regs)
        check(f"{tag}/iter_done", bits & H.SBD_IRQ_ITER_DONE and not bits & FAILURES,
              li.names(bits))
        li.check_discards(check, f"{tag}/no_retry", regs, {})
        cycles = regs["iter_cycles"]
        check(f"{tag}/budget", 0 < cycles <= lc.ITER_BUDGET,
              f"ITER_CYCLES {cycles}, budget {lc.ITER_BUDGET}")

        # Select from four cycles after the setup phase of the BEAT_COUNT read, and irq
        # rises two cycles after the last decide cycle
        select = regs["start"] + 4
        later = [cycle for cycle in rises if cycle > select]
        finish = later[0] - 2 if later else None
        check(f"{tag}/iter_cycles_exact", finish is not None and cycles == finish - select + 1,
              f"ITER_CYCLES {cycles}, select from cycle {select}, last decide cycle {finish}")

        current = lc.coefficient_values(group["words"][H.SBD_MEM_COEF])
        if tag == "roll":
            check("roll/rolled_back", bits & H.SBD_IRQ_ROLLBACK, li.names(bits))
        else:
            print(f"  info {tag}/outcome {li.names(bits)}")
        check(f"{tag}/current", np.array_equal(current, coef_kept),
              lc.first_difference(current, coef_kept))


# Solver readback

READ_CHAIN = 2
READ_TAPS = lc.SOLVE_TAPS
READ_SEED = 2
REFINED_TARGET_DB = -60.0
KAPPA_TARGET = 1e6
# Reads from these word indices after the whole read, each after its own MEM_ADDR write
PARTIAL_READS = ((0, 2), (46, 4), (50, 6), (94, 2), (30, 2), (2, 2))


def readback_script():
    """One solve at the reset loadings on a well-conditioned tap set, stopped in generate."""
    script = lc.base_script()
    lc.prepare_chain(script, READ_CHAIN, READ_TAPS, 0, lc.coefficients(READ_TAPS, READ_SEED))
    script.write(H.SBD_REG_REFINE_THRESHOLD, 0)
    lc.run_iteration(script, "solve", READ_CHAIN, refine=H.SBD_RST_REFINE)
    lc.read_results(script, "solve", READ_CHAIN, capture=False)
    for start, count in PARTIAL_READS:
        script.write(H.SBD_REG_MEM_ADDR, mem_addr(READ_CHAIN, H.SBD_MEM_SOLUTION, start))
        for index in range(count):
            script.read(H.SBD_REG_MEM_DATA, label=(f"part{start}", H.SBD_MEM_SOLUTION, index))
    script.write(H.SBD_REG_MEM_ADDR, mem_addr(READ_CHAIN, H.SBD_MEM_SOLUTION, 2 * lc.SOLUTION_ITEMS))
    script.read(H.SBD_REG_MEM_DATA, MAX32, 0, label=("solve", "past_end"), err=True)
    return script


def decode_items(words):
    items = lc.join_words(words, 2)
    return np.array([lc.solution_value((lc.signed(item, 28), lc.signed(item >> 28, 28),
                                        (item >> 56) & 63)) for item in items])


def check_readback(groups, check, folder):
    group = groups["solve"]
    regs = group["regs"]
    bits = engine_bits(regs)
    check("solve/no_event", bits == 0, li.names(bits))
    A, b = ls.accumulated(group)
    words = group["words"][H.SBD_MEM_SOLUTION]
    check("solve/words", len(words) == 4 * am.COLUMNS, f"{len(words)} words")
    values = decode_items(words)
    dc, x0 = values[:am.COLUMNS], values[am.COLUMNS:]

    scale = am.diagonal_scale(A)
    scaled = scale[:, None] * A * scale[None, :]
    refined_loading = H.SBD_RST_REFINED_LOADING
    kappa_refined = np.linalg.cond(scaled + refined_loading * 2.0 ** -15 * np.eye(am.COLUMNS))
    kappa_first = np.linalg.cond(scaled + lc.LOADING * 2.0 ** -15 * np.eye(am.COLUMNS))
    want_dc = am.refined_reference(A, b, refined_loading)
    want_x0 = am.solve_reference(A, b, lc.LOADING)
    dc_error = ll.relative(dc, want_dc)
    x0_error = ll.relative(x0, want_x0)
    check("solve/kappa_in_target", kappa_refined <= KAPPA_TARGET,
          f"loaded system kappa {kappa_refined:.3g}")
    check("solve/dc_model", db(dc_error) <= REFINED_TARGET_DB,
          f"{db(dc_error):.1f} dB against the float64 solution of the loaded system")
    check("solve/x0_model", x0_error <= kappa_first * 2 ** -15,
          f"{db(x0_error):.1f} dB, limit kappa 2^-15 = {db(kappa_first * 2 ** -15):.1f} dB")

    # Each item of a partial read is as close to the model as the norm error allows
    limits = {"dc": max(dc_error, 2 ** -20) * np.linalg.norm(want_dc),
              "x0": max(x0_error, 2 ** -20) * np.linalg.norm(want_x0)}
    reference = np.concatenate([want_dc, want_x0])
    whole = np.concatenate([dc, x0])
    for start, count in PARTIAL_READS:
        part = groups[f"part{start}"]["words"][H.SBD_MEM_SOLUTION]
        got = decode_items(part)
        items = np.arange(start // 2, start // 2 + count // 2)
        wrong = [int(item) for item, value in zip(items, got)
                 if abs(value - reference[item]) > 2 * limits["dc" if item < am.COLUMNS else "x0"]]
        check(f"part{start}/model", len(part) == count and not wrong,
              f"items {wrong} off the model" if wrong else f"items {items.tolist()}")
        same = np.array_equal(got, whole[items])
        print(f"  info part{start}: {'same as' if same else 'differs from'} the whole read")

    want = min(ll.relative(x0, dc), (2 ** 16 - 1) / 2 ** 16) * 2 ** 16
    got = regs["unrefined"] & 0xFFFF
    check("solve/unrefined_err", abs(got - want) <= max(2.0, 0.002 * want),
          f"got {got}, want {want:.1f}")

    # The update used the solution that reads back
    data = lc.decode(group["words"])
    current = data["current"]
    solution = data["solution"]
    mu = H.SBD_RST_MU
    pending = np.array([complex(lc.pending_exact(int(current[j].real), entry[0], entry[2], mu),
                                lc.pending_exact(int(current[j].imag), entry[1], entry[2], mu))
                        for j, entry in enumerate(solution[:am.COLUMNS])])
    check("solve/pending", np.array_equal(data["pending"], pending),
          lc.first_difference(data["pending"], pending))


# Loadings written at the first cycle of solve

LOAD_CHAIN = ll.CHAIN
LOAD_SEED = ll.SEED
# Reads of SEQ_STATUS every two cycles around the step change seen by the poll
PROBE_BEFORE = 20
PROBE_READS = 12


def loading_base(tag):
    """The chain of the loading cases with both registers at their first values, started on a
    fixed beat. Returns the script and the cycle offset of the commands after the start."""
    script = loop.Script()
    lr.configure(script)
    lr.prepare_chain(script, LOAD_CHAIN, lc.coefficients(lc.RESET_TAPS, LOAD_SEED))
    script.write(H.SBD_REG_REFINE, H.SBD_RST_REFINE)
    for name, old, _, _ in ll.LOADINGS.values():
        script.write(getattr(H, "SBD_REG_" + name), old)
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_SINGLE | LOAD_CHAIN << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)
    offset = lc.align_to_beat(script, (script.cycle + 4096) & ~15, (tag, "aligned"),
                              2 * ll.SPACING)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
    return script, offset


def loading_finish(script, tag):
    wait_step(script, tag, H.SBD_STEP_GENERATE, "generate")
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_STOP)
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, lc.IDLE_TIMEOUT, label=(tag, "idle"))
    script.read(H.SBD_REG_IRQ_STATUS, label=(tag, "irq"))
    ll.solution_reads(script, tag)


def probe_script(first_access=None):
    """Without first_access, the poll that first sees solve. With it, reads of SEQ_STATUS two
    cycles apart from that access cycle on."""
    script, offset = loading_base("probe")
    if first_access is None:
        wait_step(script, "probe", H.SBD_STEP_SOLVE, "solve")
    else:
        script.at(first_access - offset)
        for index in range(PROBE_READS):
            script.read(H.SBD_REG_SEQ_STATUS, label=("probe", f"status{index}"))
    loading_finish(script, "probe")
    return script


def edge_write_script(kind, access):
    """One loading written with its access phase in the given cycle, between two status reads."""
    name, _, new, _ = ll.LOADINGS[kind]
    script, offset = loading_base("run")
    script.at(access - 2 - offset)
    script.read(H.SBD_REG_SEQ_STATUS, label=("run", "status_before"))
    script.write(getattr(H, "SBD_REG_" + name), new)
    script.read(H.SBD_REG_SEQ_STATUS, label=("run", "status_after"))
    loading_finish(script, "run")
    return script


def first_solve_cycle(groups):
    """First cycle that reads solve, from reads whose data is that of the cycle before their
    access, or None when the reads do not show the change."""
    group = groups["probe"]
    seen = [(group["cycles"][f"status{k}"] - 1,
             group["regs"][f"status{k}"] & H.SBD_SEQ_STATUS_STEP_MASK == H.SBD_STEP_SOLVE)
            for k in range(PROBE_READS)]
    for (before, was), (cycle, now) in zip(seen, seen[1:]):
        if now and not was:
            return before + 1, cycle
    return None


def loading_edge_case(binary, name):
    results = {}

    def keep(tag):
        def analyse(groups, check, folder):
            results[tag] = groups
        return analyse

    failures = lc.run_script(binary, f"{name}_probe", probe_script(), keep("probe"))
    if failures:
        return [f"probe:{failure}" for failure in failures]
    poll = results["probe"]["probe"]["cycles"]["solve"]

    # Two series one cycle apart pin the first cycle of solve
    bounds = []
    for shift in (0, 1):
        tag = f"series{shift}"
        failed = lc.run_script(binary, f"{name}_{tag}", probe_script(poll - PROBE_BEFORE + shift),
                               keep(tag))
        if failed:
            return [f"{tag}:{failure}" for failure in failed]
        bounds.append(first_solve_cycle(results[tag]))
    check = loop.Checks()
    check("probe/change_seen", None not in bounds, f"first solve cycle within {bounds}")
    if None in bounds:
        return check.failed
    low = max(bound[0] for bound in bounds)
    high = min(bound[1] for bound in bounds)
    check("probe/exact", low == high, f"first solve cycle between {low} and {high}")
    if low != high:
        return check.failed
    solve = low
    print(f"  info probe: solve seen by the poll in cycle {poll}, first solve cycle {solve}")

    A, b = ls.accumulated(results["probe"]["probe"])
    base = ll.solutions(results["probe"]["probe"])
    for kind, (register, old, new, item) in ll.LOADINGS.items():
        if item == "x0":
            reference = {value: am.solve_reference(A, b, value) for value in (old, new)}
        else:
            reference = {value: am.refined_reference(A, b, value) for value in (old, new)}
        # A write whose access phase is the last cycle of correlate is seen by the first cycle of
        # solve, and one in the first cycle of solve is not
        for label, access, used in (("last_correlate", solve - 1, new), ("first_solve", solve, old)):
            tag = f"{kind}_{label}"
            failed = lc.run_script(binary, f"{name}_{tag}", edge_write_script(kind, access),
                                   keep(tag))
            if failed:
                check.failed += [f"{tag}:{failure}" for failure in failed]
                continue
            group = results[tag]["run"]
            steps = [group["regs"][key] & H.SBD_SEQ_STATUS_STEP_MASK
                     for key in ("status_before", "status_after")]
            check(f"{tag}/around_the_change", steps == [H.SBD_STEP_CORRELATE, H.SBD_STEP_SOLVE],
                  f"steps {steps} before and after the write")
            bits = group["regs"]["irq"] & li.ENGINE
            check(f"{tag}/no_event", bits == 0, li.names(bits))
            A_run, b_run = ls.accumulated(group)
            check(f"{tag}/same_capture", np.array_equal(A, A_run) and np.array_equal(b, b_run))
            found = ll.solutions(group)
            unused = old if used == new else new
            errors = {value: ll.relative(found[item], reference[value]) for value in (old, new)}
            check(f"{tag}/{item}_follows_{register.lower()}_{used}",
                  errors[used] * 4 < errors[unused],
                  f"{item} against the model with {register} {used}: {db(errors[used]):.1f} dB, "
                  f"with {unused}: {db(errors[unused]):.1f} dB")
            parts = ("dc", "x0") if used == old else (("x0",) if item == "dc" else ())
            for part in parts:
                check(f"{tag}/{part}_as_unwritten", np.array_equal(found[part], base[part]),
                      lc.first_difference(found[part], base[part]))
    return check.failed


# Steadiness at the edges of the verify window

STEADY_CHAIN = st.AFTER_CHAIN
EDGE_INSET = 96
EDGES = {"start": am.VERIFY_WINDOW.start + EDGE_INSET, "end": am.VERIFY_WINDOW.stop - 1 - EDGE_INSET}
KINDS = {"step_1db": (-1.0, st.LONG), "step_10db": (-10.0, st.LONG), "dropout": (-300.0, 100)}
SHORT_DROPOUT = 20


def calibration_script():
    """The undisturbed iteration of the chain: step times and the capture after the commit."""
    script = st.base_script()
    st.iteration(script, "calibration", STEADY_CHAIN, 0)
    st.capture_reads(script, "calibration", STEADY_CHAIN)
    return script


def calibration(binary):
    def compute():
        script = calibration_script()
        found = {}

        def analyse(groups, check, folder):
            group = groups["calibration"]
            regs = group["regs"]
            steps = st.step_cycles(group)
            start = st.capture_start(check, "calibration", group, STEADY_CHAIN,
                                     steps["verify_after"])
            g, X = st.steadiness(check, "calibration", group, STEADY_CHAIN)
            segment, ratio = st.worst_segment(g, X)
            check("calibration/steady", not am.unsteady(g, X, H.SBD_RST_STEADY_RHO),
                  f"largest |g_k|/X_k {ratio:.4f} in segment {segment}")
            check("calibration/discards", all(regs[name] == 0 for name in li.DISCARDS),
                  str({name: regs[name] for name in li.DISCARDS}))
            found.update(iter_cycles=regs["iter_cycles"], steps=steps, after=start,
                         before=steps["verify_before"] + st.QUIET // 2)
            print(f"  info calibration: ITER_CYCLES {regs['iter_cycles']}, steps {steps}, "
                  f"capture after the commit from cycle {start}")

        failed = lc.run_script(binary, "review_calibration", script, analyse)
        return {"found": found if found.get("after") is not None and not failed else None,
                "failed": failed}
    return loop.shared(binary, "review_calibration", "steady", compute)


def burst_at(capture, sample, cycles, gain_db):
    begin = st.window_cycle(capture, sample)
    if cycles < st.LONG:
        begin -= cycles // 2
    return begin, cycles, gain_db


def window_sample(capture, cycle):
    """Window sample whose feedback the receiver computes in the given cycle."""
    return 3 * (cycle - capture + st.ORX_LEAD) - st.FEEDBACK_DELAY


def landing(check, tag, capture, burst):
    start, cycles, _ = burst
    window = am.VERIFY_WINDOW
    first = math.floor(window_sample(capture, start))
    last = math.floor(window_sample(capture, start + cycles)) - 1 if cycles < st.LONG else None
    segment = (first - window.start) // am.SEGMENT
    print(f"  info {tag}: disturbance from window sample {first}"
          + (f" to {last}" if last is not None else " on") + f", segment {segment} "
          f"(window {window.start} to {window.stop - 1})")
    inside = window.start < first if last is None else last >= window.start
    check(f"{tag}/in_window", first < window.stop and inside,
          f"disturbed from sample {first}" + (f" to {last}" if last is not None else ""))


def model_verdict(check, tag, group):
    g, X = st.steadiness(check, tag, group, STEADY_CHAIN)
    segment, ratio = st.worst_segment(g, X)
    unsteady = am.unsteady(g, X, H.SBD_RST_STEADY_RHO)
    print(f"  info {tag}: the model finds the capture {'unsteady' if unsteady else 'steady'}, "
          f"largest |g_k|/X_k {ratio:.4f} in segment {segment}, rho "
          f"{H.SBD_RST_STEADY_RHO / 2 ** 16:.4f}")
    return unsteady


def before_script(burst):
    """The only verify-before try disturbed, and a stop once the step has passed, so the
    buffers keep the try whatever the engine decided."""
    script = st.base_script(tries=1)
    tag = "run"
    lg.arm_single(script, STEADY_CHAIN)
    lc.align_to_beat(script, script.first, (tag, "aligned"), 2 * st.SLOT)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
    wait_step(script, tag, H.SBD_STEP_VERIFY_BEFORE, "at_verify_before")
    script.wait(H.SBD_REG_SEQ_STATUS, PAST_VERIFY_BEFORE, 0, lc.ITER_TIMEOUT, not_equal=True,
                label=(tag, "left_verify_before"))
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_STOP)
    li.finish(script, tag, STEADY_CHAIN)
    script.read(H.SBD_REG_IRQ_STATUS, label=(tag, "irq"))
    lc.read_memory(script, STEADY_CHAIN, H.SBD_MEM_COEF, 2 * am.COLUMNS, tag)
    st.capture_reads(script, tag, STEADY_CHAIN)
    script.plusargs = st.burst_plusargs(*burst)
    return script


def before_run(binary, name, ref, burst, tag):
    script = before_script(burst)
    coef = st.after_coefficients()

    def analyse(groups, check, folder):
        group = groups["run"]
        regs = group["regs"]
        left = regs["left_verify_before"] & H.SBD_SEQ_STATUS_STEP_MASK
        capture = st.capture_start(check, tag, group, STEADY_CHAIN,
                                   st.step_cycles(group)["verify_before"])
        if capture is None:
            return
        landing(check, tag, capture, burst)
        unsteady = model_verdict(check, tag, group)
        if unsteady:
            # The last try before the commit: skipped, nothing swapped
            st.check_end(check, tag, regs, ROLLED | H.SBD_IRQ_SKIPPED, {"unsteady": 1},
                         skipped=1 << STEADY_CHAIN)
            check(f"{tag}/to_decide", left in (H.SBD_STEP_DECIDE, H.SBD_STEP_IDLE),
                  f"step {left} after verify before")
            check(f"{tag}/iter_cycles", regs["iter_cycles"] > 0, f"ITER_CYCLES {regs['iter_cycles']}")
        else:
            # Kept by the steadiness check, so it went on to commit, where the stop rolled back
            st.check_end(check, tag, regs, H.SBD_IRQ_ROLLBACK, {})
            check(f"{tag}/to_commit", left == H.SBD_STEP_COMMIT, f"step {left} after verify before")
            check(f"{tag}/iter_cycles", regs["iter_cycles"] == 0,
                  f"ITER_CYCLES {regs['iter_cycles']}, a stopped iteration leaves it")
        check(f"{tag}/shadow_dropped", st.act_after_rollback(regs["act_status"]),
              f"ACT_STATUS {regs['act_status']:x}")
        st.check_coefficients(check, tag, group, coef)

    return lc.run_script(binary, f"{name}_{tag}", script, analyse,
                         plusargs=lc.QUIET_RECEIVER + script.plusargs)


def after_run(binary, name, ref, burst, tag):
    """A disturbance in the capture after the commit, with tries and hold-off to spare."""
    script = st.disturbed_script(STEADY_CHAIN, burst, watch_discard=False)
    coef = st.after_coefficients()

    def analyse(groups, check, folder):
        group = groups["run"]
        regs = group["regs"]
        capture = st.capture_start(check, tag, group, STEADY_CHAIN,
                                   st.step_cycles(group)["verify_after"])
        if capture is None:
            return
        landing(check, tag, capture, burst)
        check(f"{tag}/first_try_in_buffer", capture == ref["after"],
              f"capture from cycle {capture}, the undisturbed first try from {ref['after']}")
        extra = regs["iter_cycles"] - ref["iter_cycles"]
        check(f"{tag}/no_retry", abs(extra) <= st.DECIDE_SLACK,
              f"ITER_CYCLES {extra} over the undisturbed run, a retry adds over {st.HOLDOFF}")
        unsteady = model_verdict(check, tag, group)
        bits = engine_bits(regs)
        if unsteady:
            st.check_end(check, tag, regs, ROLLED, {"unsteady": 1})
            check(f"{tag}/shadow_dropped", st.act_after_rollback(regs["act_status"]),
                  f"ACT_STATUS {regs['act_status']:x}")
        else:
            # A steady capture goes to the compare, whose inputs are not all read back here
            li.check_discards(check, tag, regs, {})
            check(f"{tag}/compared", bits & H.SBD_IRQ_ITER_DONE and not bits & FAILURES,
                  li.names(bits))
            print(f"  info {tag}: the compare gave {li.names(bits)}")
        st.check_coefficients(check, tag, group, coef)

    return lc.run_script(binary, f"{name}_{tag}", script, analyse,
                         plusargs=lc.QUIET_RECEIVER + script.plusargs)


def edge_case(kind, side):
    gain_db, cycles = KINDS[kind]
    run = before_run if side == "before" else after_run

    def case(binary, name):
        shared = calibration(binary)
        ref = shared["found"]
        if ref is None:
            return [f"calibration:{failure}" for failure in shared["failed"]] or ["calibration"]
        failures = []
        for position, sample in EDGES.items():
            burst = burst_at(ref[side], sample, cycles, gain_db)
            failed = run(binary, name, ref, burst, position)
            failures += [f"{position}:{failure}" for failure in failed]
        return failures
    return case


def short_after_case(binary, name):
    """A dropout of 20 beats inside one segment of the capture after the commit."""
    shared = calibration(binary)
    ref = shared["found"]
    if ref is None:
        return [f"calibration:{failure}" for failure in shared["failed"]] or ["calibration"]
    burst = burst_at(ref["after"], st.SHORT_AT, SHORT_DROPOUT, KINDS["dropout"][0])
    return [f"short:{failure}" for failure in after_run(binary, name, ref, burst, "short")]


# Every try before the commit unsteady

ALL_TRIES = 2


def all_tries_script():
    """A threshold that no capture meets, so both tries before the commit are unsteady."""
    script = st.base_script(tries=ALL_TRIES)
    tag = "run"
    script.write(H.SBD_REG_STEADY_RHO, 1)
    lg.arm_single(script, STEADY_CHAIN)
    # irq rises with ITER_DONE alone, which gives the last cycle of the iteration
    script.write(H.SBD_REG_IRQ_ENABLE, H.SBD_IRQ_ITER_DONE)
    lc.align_to_beat(script, script.first, (tag, "aligned"), 2 * st.SLOT)
    script.read(H.SBD_REG_BEAT_COUNT, label=(tag, "start"))
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
    wait_step(script, tag, H.SBD_STEP_VERIFY_BEFORE, "at_verify_before")
    script.wait(H.SBD_REG_DISCARD_UNSTEADY, MAX32, 0, lc.ITER_TIMEOUT, not_equal=True,
                label=(tag, "first_discard"))
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "after_first"))
    script.read(H.SBD_REG_IRQ_STATUS, label=(tag, "irq_after_first"))
    # Decide can pass between two polls, so the skip field stands in for it
    script.wait(H.SBD_REG_SEQ_STATUS, PAST_VERIFY_BEFORE, 0, lc.ITER_TIMEOUT, not_equal=True,
                label=(tag, "left_verify_before"))
    li.finish(script, tag, STEADY_CHAIN)
    script.read(H.SBD_REG_IRQ_STATUS, label=(tag, "irq"))
    for memory in (H.SBD_MEM_COEF, H.SBD_MEM_PREV):
        lc.read_memory(script, STEADY_CHAIN, memory, 2 * am.COLUMNS, tag)
    st.capture_reads(script, tag, STEADY_CHAIN)
    script.write(H.SBD_REG_STEADY_RHO, H.SBD_RST_STEADY_RHO)
    return script


def all_tries_case(binary, name):
    shared = calibration(binary)
    ref = shared["found"]
    if ref is None:
        return [f"calibration:{failure}" for failure in shared["failed"]] or ["calibration"]
    script = all_tries_script()
    coef = st.after_coefficients()
    identity = np.zeros(am.COLUMNS, complex)
    identity[0] = 1 << 14

    def analyse(groups, check, folder):
        group = groups["run"]
        regs, cycles = group["regs"], group["cycles"]
        st.check_end(check, "run", regs, ROLLED | H.SBD_IRQ_SKIPPED, {"unsteady": ALL_TRIES},
                     skipped=1 << STEADY_CHAIN)

        # The first unsteady try counts while the step still reads verify before, with no bit yet
        after = regs["after_first"]
        check("run/first_in_verify_before", after & BUSY_STEP
              == H.SBD_SEQ_STATUS_BUSY | H.SBD_STEP_VERIFY_BEFORE, f"SEQ_STATUS {after:08x}")
        check("run/first_no_bit", regs["irq_after_first"] & li.ENGINE == 0,
              li.names(regs["irq_after_first"] & li.ENGINE))
        check("run/first_count", regs["first_discard"] == 1, f"DISCARD_UNSTEADY {regs['first_discard']}")

        # Two tries and one hold-off, then decide
        try_length = ref["steps"]["commit"] - ref["steps"]["verify_before"]
        length = cycles["left_verify_before"] - cycles["at_verify_before"]
        want = ALL_TRIES * try_length + (ALL_TRIES - 1) * st.HOLDOFF
        check("run/tries_and_holdoff", abs(length - want) <= 4 * st.POLL,
              f"verify before {length} cycles, {ALL_TRIES} tries and the hold-off {want}")

        cycles_read = regs["iter_cycles"]
        select = regs["start"] + 4
        rises = [cycle for cycle, level in lc.irq_changes(folder) if level == 1 and cycle > select]
        finish = rises[0] - 2 if rises else None
        check("run/iter_cycles_exact", finish is not None and cycles_read == finish - select + 1,
              f"ITER_CYCLES {cycles_read}, select from cycle {select}, last decide cycle {finish}")

        check("run/shadow_dropped", st.act_after_rollback(regs["act_status"]),
              f"ACT_STATUS {regs['act_status']:x}")
        st.check_coefficients(check, "run", group, coef)
        previous = lc.coefficient_values(group["words"][H.SBD_MEM_PREV])
        check("run/previous_kept", np.array_equal(previous, identity),
              lc.first_difference(previous, identity))
        st.check_unsteady(check, "run", group, STEADY_CHAIN, rho=1)

    return lc.run_script(binary, name, script, analyse)


# The verify compare on both captures

WORSE_SLOT = 5 * loop.PERIOD


def worse_script(cases, stop):
    """Each chain from its own slot, so a run stopped after verify before and a whole run
    capture the same beats and receiver noise before the commit."""
    script = lc.base_script()
    script.write(H.SBD_REG_MU, 0)
    script.write(H.SBD_REG_REFINE, 0)
    for case in cases:
        lv.prepare(script, case)
    first = (script.cycle + 4096) & ~15
    for index, case in enumerate(cases):
        tag = f"chain{case.chain}"
        lg.arm_single(script, case.chain)
        lc.align_to_beat(script, first + index * WORSE_SLOT, (tag, "aligned"), 2 * WORSE_SLOT)
        script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
        wait_step(script, tag, H.SBD_STEP_VERIFY_BEFORE, "at_verify_before")
        if stop:
            script.wait(H.SBD_REG_SEQ_STATUS, PAST_VERIFY_BEFORE, 0, lc.ITER_TIMEOUT,
                        not_equal=True, label=(tag, "at_commit"))
            script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_STOP)
        else:
            wait_step(script, tag, H.SBD_STEP_COMMIT, "at_commit")
        li.finish(script, tag, case.chain)
        script.read(H.SBD_REG_IRQ_STATUS, label=(tag, "irq"))
        lc.read_memory(script, case.chain, H.SBD_MEM_COEF, 2 * am.COLUMNS, tag)
        for label, addr in lc.ALIGN_REGS.items():
            script.read(addr, label=(tag, label))
        lc.read_memory(script, case.chain, H.SBD_MEM_Z, 3 * am.VERIFY_BEATS, tag)
        lc.read_memory(script, case.chain, H.SBD_MEM_Y, 3 * am.VERIFY_BEATS, tag)
    return script


def verify_sums(check, tag, group, chain):
    """E, X and the steadiness verdict of the capture in the buffers, from its read-back fit."""
    regs = {name: lc.signed(group["regs"][name], 32) for name in lc.ALIGN_REGS}
    x = lv.complex_samples(lc.capture_beats(group["words"][H.SBD_MEM_Z]))
    y = lc.y_samples(group["words"][H.SBD_MEM_Y])
    h = np.array([regs[f"farrow{k}"] for k in range(4)], np.int64)
    y1 = am.farrow(y, regs["align_delay"] & 0xFF, h)
    G, _ = am.gain_dc(x, y1, am.VERIFY_WINDOW)
    G_read = complex(regs["gain_i"], regs["gain_q"]) / 2 ** 16
    check(f"{tag}/verify_gain", abs(G_read - G) < 2 ** -12 * abs(G),
          f"read {G_read:.6f}, fit of the buffers {G:.6f}")
    ytilde = am.reader(y1, complex(regs["dc_i"], regs["dc_q"]),
                       complex(regs["recip_i"], regs["recip_q"]), regs["recip_shift"])
    window = am.VERIFY_WINDOW
    E, X = am.verify_error(ytilde[window], x[window])
    g, Xk = am.steadiness_sums(ytilde[window], x[window])
    return E, X, am.unsteady(g, Xk, H.SBD_RST_STEADY_RHO), st.worst_segment(g, Xk)[1]


def worse_case(factor):
    def case(binary, name):
        cases = [st.WorseCase(chain, shift, factor) for chain, shift in st.WORSE_CHAINS]
        found = {}
        for stop in (True, False):
            label = "before" if stop else "whole"
            script = worse_script(cases, stop)

            def analyse(groups, check, folder, label=label):
                found[label] = groups
            failed = lc.run_script(binary, f"{name}_{label}", script, analyse, plusargs=())
            if failed:
                return [f"{label}:{failure}" for failure in failed]

        check = loop.Checks()
        for case in cases:
            tag = f"chain{case.chain}"
            check(f"{tag}/model_factor", abs(case.ratio / case.factor - 1) <= st.WORSE_TOLERANCE,
                  f"the model finds the new tables {case.ratio:.2f} times worse")
            before, whole = found["before"][tag], found["whole"][tag]
            same = all(before["regs"][key] == whole["regs"][key]
                       for key in ("align_delay", "farrow0", "farrow1", "farrow2", "farrow3"))
            same = same and before["cycles"]["at_verify_before"] == whole["cycles"]["at_verify_before"]
            check(f"{tag}/same_main_capture", same, "" if same else "alignment or step times differ")
            li.check_discards(check, f"{tag}/before", before["regs"], {})
            E_old, X_old, unsteady_old, ratio_old = verify_sums(check, f"{tag}/before", before,
                                                                case.chain)
            check(f"{tag}/before_steady", not unsteady_old, f"largest |g_k|/X_k {ratio_old:.4f}")
            E_new, X_new, unsteady_new, ratio_new = verify_sums(check, f"{tag}/after", whole,
                                                                case.chain)
            level = (E_new / X_new) / (E_old / X_old)
            roll = unsteady_new or am.rollback(E_old, X_old, E_new, X_new, H.SBD_RST_VERIFY_MARGIN)
            print(f"  info {tag}: E/X of the captures {db(E_old / X_old) / 2:.2f} dB before, "
                  f"{db(E_new / X_new) / 2:.2f} dB after, ratio {level:.3f} against "
                  f"{1 + H.SBD_RST_VERIFY_MARGIN / 2 ** 16:.3f}, after capture "
                  f"{'unsteady' if unsteady_new else 'steady'} ({ratio_new:.4f})")
            regs = whole["regs"]
            want_bits = ROLLED if roll else H.SBD_IRQ_ITER_DONE
            got_bits = engine_bits(regs)
            check(f"{tag}/decide", got_bits == want_bits,
                  f"got {li.names(got_bits)}, want {li.names(want_bits)}")
            li.check_discards(check, f"{tag}/whole", regs, {"unsteady": 1} if unsteady_new else {})
            # MU is zero, so keeping and rolling back both leave the coefficients software wrote
            current = lc.coefficient_values(whole["words"][H.SBD_MEM_COEF])
            check(f"{tag}/current", np.array_equal(current, case.coef),
                  lc.first_difference(current, case.coef))
        return check.failed
    return case


CASES = {"review_budget": (budget_script, check_budget),
         "review_readback": (readback_script, check_readback)}
RUNNERS = {f"review_{kind}_{side}": edge_case(kind, side)
           for kind in KINDS for side in ("before", "after")}
RUNNERS.update({"review_loading_edge": loading_edge_case, "review_all_tries": all_tries_case,
                "review_dropout_short_after": short_after_case,
                "review_worse_2x": worse_case(2), "review_worse_3x": worse_case(3)})
NAMES = dict.fromkeys(list(CASES) + list(RUNNERS))


def run_case(binary, name):
    if name in RUNNERS:
        return RUNNERS[name](binary, name)
    make_script, checker = CASES[name]
    return lc.run_script(binary, name, make_script(), checker)


if __name__ == "__main__":
    sys.exit(lc.main(__doc__, NAMES, run_case))
