#!/usr/bin/env python3
"""Closed-loop cases for table ownership, commits around generate and engine hangs."""
import sys

import numpy as np

import loop
import loop_cases as lc
import loop_control as lcon
import loop_irq as li
import loop_reset as lr
import loop_verify as lv
import sbd_adapt_model as am
from cases_header import load_header
from loop_irq import chain_reg, wait_step

sm = loop.sm
H = load_header()
MAX32 = 0xFFFFFFFF

STATUS_STEP = H.SBD_SEQ_STATUS_STEP_MASK
ACT_PENDING = H.SBD_ACT_STATUS_PENDING
ACT_LOADED = H.SBD_ACT_STATUS_LOADED0 | H.SBD_ACT_STATUS_LOADED1
FAILURES = H.SBD_IRQ_SKIPPED | H.SBD_IRQ_PIVOT_FAIL | H.SBD_IRQ_ALIGN_FAIL
OTHER_TAPS = 0x01234567

# Receiver that gives its DC offset alone: signal and noise scaled to nothing
DC_ONLY = (100, -60)
DC_PLUSARGS = [f"+orx_dc_i={DC_ONLY[0]}", f"+orx_dc_q={DC_ONLY[1]}", "+orx_burst_db=-300"]
LONG_WINDOW = 100_000_000
# A flat correlation passes the peak test at a ratio of 1.0
FLAT_RATIO = 16


def arm_single(script, chain):
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)
    script.write(H.SBD_REG_IRQ_ENABLE, li.ENGINE)
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_SINGLE | chain << H.SBD_SEQ_CTRL_CHAIN_SHIFT)


def start_single(script, chain):
    arm_single(script, chain)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)


def aligned_start(script, tag, lead=16384):
    """Wait for the beat lead cycles on, rounded down to a multiple of 16, and return it."""
    start = (script.cycle + lead) & ~15
    lc.align_to_beat(script, start, (tag, "aligned"))
    return start


def arm_single_aligned(script, chain):
    """Arm a single iteration and wait for a start beat that is a multiple of 16."""
    arm_single(script, chain)
    return aligned_start(script, "run")


def prepared_script(chain, coef):
    script = loop.Script()
    lr.configure(script)
    lr.prepare_chain(script, chain, coef)
    return script


def stop_and_wait(script, tag):
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_STOP)
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, lc.IDLE_TIMEOUT,
                label=(tag, "idle"))


def finish(script, tag):
    script.wait(H.SBD_REG_IRQ_STATUS, li.ENGINE, 0, lc.ITER_TIMEOUT, not_equal=True,
                label=(tag, "event"))
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, lc.IDLE_TIMEOUT,
                label=(tag, "idle"))
    script.read(H.SBD_REG_ITER_CYCLES, label=(tag, "iter_cycles"))


def finish_with_irq(script, tag, chain):
    li.finish(script, tag, chain)
    script.read(H.SBD_REG_IRQ_STATUS, label=(tag, "irq"))


def final_dump(script, chain):
    lcon.settle_and_dump(script, "final", chain)
    lcon.closing_state(script, "final", chain)


def dump_both_banks(script, chain):
    """Dump the bank in use, then the other one after a late commit."""
    lcon.settle_and_dump(script, "first", chain)
    script.write(chain_reg(chain, "COMMIT_BEAT"), 0)
    script.write(chain_reg(chain, "COMMIT"), 0)
    lcon.settle_and_dump(script, "second", chain)


def check_step(check, name, value, step):
    check(name, value & (H.SBD_SEQ_STATUS_BUSY | STATUS_STEP) == H.SBD_SEQ_STATUS_BUSY | step,
          f"SEQ_STATUS {value:08x}, want step {step}")


def check_final(check, tag, group, window, chain, old):
    """Iteration done, and the DAC output on the tables of whichever set is current."""
    regs, words = group["regs"], group["words"]
    bits = regs["irq"] & li.ENGINE
    check(f"{tag}/iter_done", bits & H.SBD_IRQ_ITER_DONE, li.names(bits))
    check(f"{tag}/no_failure_bits", not bits & FAILURES, li.names(bits))
    status = regs["status"]
    check(f"{tag}/idle", status & (H.SBD_SEQ_STATUS_BUSY | STATUS_STEP) == 0,
          f"SEQ_STATUS {status:08x}")
    # A rolled-back iteration leaves its tables in the shadow bank, marked not loaded
    act = regs["act_status"]
    want = ACT_LOADED
    if bits & H.SBD_IRQ_ROLLBACK:
        want = H.SBD_ACT_STATUS_LOADED0 << (act & H.SBD_ACT_STATUS_BANK)
    check(f"{tag}/banks_loaded", act & (ACT_LOADED | ACT_PENDING) == want,
          f"ACT_STATUS {act:x}, want loaded bits {want:x}")

    current = lc.coefficient_values(words[lc.MEM_CURRENT])
    previous = lc.coefficient_values(words[lc.MEM_PREVIOUS])
    pending = lc.coefficient_values(words[lc.MEM_PENDING])
    if bits & H.SBD_IRQ_ROLLBACK:
        print(f"  info {tag} rolled back")
        check(f"{tag}/current_restored", np.array_equal(current, old),
              lc.first_difference(current, old))
        other = pending
    else:
        print(f"  info {tag} kept")
        check(f"{tag}/current_pending", np.array_equal(current, pending),
              lc.first_difference(current, pending))
        check(f"{tag}/previous_old", np.array_equal(previous, old),
              lc.first_difference(previous, old))
        other = old
    lcon.check_dac(check, f"{tag}", window, chain, current, other)


def check_both_banks(check, groups, windows, chain, current, other):
    engine = groups["second"]["regs"]["irq"] & li.ENGINE
    check("second/no_engine_event", engine == 0, li.names(engine))
    for tag in ("first", "second"):
        lcon.check_dac(check, tag, windows.get(tag), chain, current, other)


# Software commits and table writes from generate to verify after

STEPS_CHAIN = 1
STEPS_SEED = 81
OWNED_STEPS = {H.SBD_STEP_GENERATE: "generate", H.SBD_STEP_VERIFY_BEFORE: "verify_before",
               H.SBD_STEP_COMMIT: "commit", H.SBD_STEP_VERIFY_AFTER: "verify_after"}


def steps_script():
    chain = STEPS_CHAIN
    script = prepared_script(chain, lc.coefficients(lc.RESET_TAPS, STEPS_SEED))
    script.write(chain_reg(chain, "COMMIT_BEAT"), 0)
    start_single(script, chain)
    tag = "run"
    for step, name in OWNED_STEPS.items():
        wait_step(script, tag, step, f"at_{name}")
        # A late point, so an accepted commit would swap at once
        script.write(chain_reg(chain, "COMMIT"), 0, err=True)
        script.write(H.SBD_REG_TBL_ADDR, chain << H.SBD_TBL_ADDR_CHAIN_SHIFT | 9)
        script.write(H.SBD_REG_TBL_SLOPE, 0x7FFF7FFF, err=True)
        script.read(H.SBD_REG_TBL_ADDR, MAX32, chain << H.SBD_TBL_ADDR_CHAIN_SHIFT | 9)
        script.write(chain_reg(chain, "ACT_TAPS"), OTHER_TAPS, err=True)
        script.read(chain_reg(chain, "ACT_TAPS"), MAX32, H.SBD_RST_ACT_TAPS)
        script.read(chain_reg(chain, "ACT_STATUS"), label=(tag, f"act_{name}"))
        script.read(H.SBD_REG_SEQ_STATUS, label=(tag, f"still_{name}"))
    finish(script, tag)
    script.read(H.SBD_REG_IRQ_STATUS, H.SBD_IRQ_LATE_COMMIT(chain), 0)
    final_dump(script, chain)
    return script


def check_steps(groups, check, windows):
    regs = groups["run"]["regs"]
    for step, name in OWNED_STEPS.items():
        check_step(check, f"run/still_{name}", regs[f"still_{name}"], step)
        act = regs[f"act_{name}"]
        # In commit the engine's own swap is pending
        if step != H.SBD_STEP_COMMIT:
            check(f"run/no_pending_{name}", act & ACT_PENDING == 0, f"ACT_STATUS {act:x}")
    check_final(check, "final", groups["final"], windows.get("final"), STEPS_CHAIN,
                lc.coefficients(lc.RESET_TAPS, STEPS_SEED))


# Software commit taken in solve and still pending when generate begins

PENDING_CHAIN = 2
PENDING_SEED = 82
PENDING_LANE = 1
# Beats from the start to the point, which lies past the start of generate
# (about 192,100 beats on, read back as gen_beat) and inside verify before
PENDING_POINT = 195_000


def pending_script():
    chain = PENDING_CHAIN
    script = prepared_script(chain, lc.coefficients(lc.RESET_TAPS, PENDING_SEED))
    start = arm_single_aligned(script, chain)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
    script.points = {"start": start, "point": start + PENDING_POINT}

    tag = "run"
    wait_step(script, tag, H.SBD_STEP_SOLVE, "at_solve")
    script.write(chain_reg(chain, "COMMIT_BEAT"), start + PENDING_POINT)
    script.write(chain_reg(chain, "COMMIT"), PENDING_LANE)
    script.read(H.SBD_REG_BEAT_COUNT, label=(tag, "commit_beat"))
    script.read(chain_reg(chain, "ACT_STATUS"), label=(tag, "act_commit"))
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "still_solve"))
    wait_step(script, tag, H.SBD_STEP_GENERATE, "at_generate")
    script.read(H.SBD_REG_BEAT_COUNT, label=(tag, "gen_beat"))
    script.read(chain_reg(chain, "ACT_STATUS"), label=(tag, "act_generate"))
    finish(script, tag)
    final_dump(script, chain)
    return script


def check_pending(script):
    def analyse(groups, check, windows):
        regs = groups["run"]["regs"]
        point = script.points["point"]
        check_step(check, "run/still_solve", regs["still_solve"], H.SBD_STEP_SOLVE)
        check("run/commit_taken", regs["act_commit"] & ACT_PENDING,
              f"ACT_STATUS {regs['act_commit']:x} after the COMMIT write")
        # The case means something only when the swap was still ahead at generate
        gen = regs["gen_beat"]
        check("run/pending_at_generate", regs["act_generate"] & ACT_PENDING and gen < point,
              f"ACT_STATUS {regs['act_generate']:x} at beat {gen}, point {point} "
              f"({point - gen} beats later)")
        check_final(check, "final", groups["final"], windows.get("final"), PENDING_CHAIN,
                    lc.coefficients(lc.RESET_TAPS, PENDING_SEED))
    return analyse


# Main capture of a receiver that gives DC alone

ZERO_CHAIN = 3
ZERO_SEED = 83


def zero_gain_script():
    chain = ZERO_CHAIN
    script = loop.Script()
    lr.configure(script)
    script.write(H.SBD_REG_ALIGN_RATIO, FLAT_RATIO)
    lr.prepare_chain(script, chain, lc.coefficients(lc.RESET_TAPS, ZERO_SEED))
    script.read(chain_reg(chain, "ACT_STATUS"), label=("run", "act_before"))
    start_single(script, chain)
    tag = "run"
    finish(script, tag)
    results = [("irq", H.SBD_REG_IRQ_STATUS), ("status", H.SBD_REG_SEQ_STATUS),
               ("act_status", chain_reg(chain, "ACT_STATUS"))]
    for name, addr in results + list(lc.ALIGN_REGS.items()):
        script.read(addr, label=(tag, name))
    lc.read_results(script, tag, chain)
    return script


def check_alignment(check, tag, regs, z, y):
    """Model delay search against the delay read back, and the fit (G, d) on the read taps."""
    R = am.xcorr(*am.envelopes(z, y))
    _, _, d_int, mu, fail = am.peak_and_fraction(R, FLAT_RATIO)
    read = {name: lc.signed(regs[name], 32) for name in lc.ALIGN_REGS}
    dut_int, dut_mu = read["align_delay"] & 0xFF, (read["align_delay"] >> 16) & 0xFFFF
    check(f"{tag}/model_align_pass", not fail, "")
    check(f"{tag}/align_delay", (dut_int, dut_mu) == (d_int, mu),
          f"got {dut_int} {dut_mu}, want {d_int} {mu}")
    h_read = np.array([read[f"farrow{k}"] for k in range(4)], np.int64)
    return read, am.gain_dc(z, am.farrow(y, dut_int, h_read))


def check_fit_reset(check, tag, read):
    """No alignment of the case has passed the gain check, so the fit reads its reset value."""
    fit = {name: read[name] for name in ("gain_i", "gain_q", "dc_i", "dc_q", "recip_i",
                                         "recip_q", "recip_shift")}
    check(f"{tag}/fit_not_published", not any(fit.values()), str(fit))


def check_zero_gain(groups, check, windows):
    group = groups["run"]
    regs = group["regs"]
    data = lc.decode(group["words"])
    z, y = data["z"], data["y"]
    feedback = complex(*DC_ONLY)
    check("run/dc_feedback", np.all(y == feedback), f"{int(np.sum(y != feedback))} samples differ")

    # The delay search passes, so the new delay and taps are read back
    read, (G, _) = check_alignment(check, "run", regs, z, y)

    # The fit of a constant is zero and fails the gain check
    check("run/model_gain_fails", G == 0 and am.gain_fails(G), f"fit {G}")
    check_fit_reset(check, "run", read)

    bits = regs["irq"] & li.ENGINE
    check("run/align_fail", bits == H.SBD_IRQ_ALIGN_FAIL, li.names(bits))
    check("run/idle", regs["status"] & (H.SBD_SEQ_STATUS_BUSY | STATUS_STEP) == 0,
          f"SEQ_STATUS {regs['status']:08x}")
    check("run/iter_cycles", regs["iter_cycles"] == 0, f"ITER_CYCLES {regs['iter_cycles']}")
    check("run/bank", regs["act_status"] == regs["act_before"],
          f"ACT_STATUS {regs['act_before']:x} before, {regs['act_status']:x} after")
    old = lc.coefficients(lc.RESET_TAPS, ZERO_SEED)
    check("run/coefficients", np.array_equal(data["current"], old),
          lc.first_difference(data["current"], old))


# Verify captures of a receiver that gives DC alone

VERIFY_CHAIN = 0
VERIFY_SEED = 84
# From the start to the middle of correlate, after the main capture
VERIFY_DC_FROM = 40_000


def verify_zero_script():
    chain = VERIFY_CHAIN
    script = prepared_script(chain, lc.coefficients(lc.RESET_TAPS, VERIFY_SEED))
    start = arm_single_aligned(script, chain)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
    script.plusargs = [f"+orx_burst_start={start + VERIFY_DC_FROM}",
                       f"+orx_burst_cycles={LONG_WINDOW}"]
    script.dc_from = start + VERIFY_DC_FROM
    wait_step(script, "run", H.SBD_STEP_ALIGN, "at_align")
    script.read(H.SBD_REG_BEAT_COUNT, label=("run", "align_beat"))
    wait_step(script, "run", H.SBD_STEP_SOLVE, "at_solve")
    script.read(H.SBD_REG_BEAT_COUNT, label=("run", "solve_beat"))
    finish(script, "run")
    final_dump(script, chain)
    return script


def check_verify_zero(script):
    def analyse(groups, check, windows):
        # The main capture must see the signal and both verify captures the DC alone
        regs = groups["run"]["regs"]
        check("run/dc_window", regs["align_beat"] < script.dc_from < regs["solve_beat"],
              f"align at beat {regs['align_beat']}, solve at {regs['solve_beat']}, "
              f"DC alone from {script.dc_from}")
        check_final(check, "final", groups["final"], windows.get("final"), VERIFY_CHAIN,
                    lc.coefficients(lc.RESET_TAPS, VERIFY_SEED))
    return analyse


# Feedback gain of about one LSB of G

SMALL_CHAIN = 1
SMALL_SEED = 87
SMALL_PLUSARGS = ["+orx_gain_db=-95", f"+orx_dc_i={DC_ONLY[0]}", f"+orx_dc_q={DC_ONLY[1]}"]


def small_gain_script():
    chain = SMALL_CHAIN
    script = loop.Script()
    lr.configure(script)
    script.write(H.SBD_REG_ALIGN_RATIO, FLAT_RATIO)
    lr.prepare_chain(script, chain, lc.coefficients(lc.RESET_TAPS, SMALL_SEED))

    # Stopped in align, so the buffers and the fit stay readable
    tag = "align"
    start_single(script, chain)
    wait_step(script, tag, H.SBD_STEP_ALIGN, "at_align")
    stop_and_wait(script, tag)
    for name, addr in [("irq", H.SBD_REG_IRQ_STATUS)] + list(lc.ALIGN_REGS.items()):
        script.read(addr, label=(tag, name))
    lc.read_memory(script, chain, lc.MEM_Z, 3 * lc.CAPTURE_BEATS, tag)
    lc.read_memory(script, chain, lc.MEM_Y, 3 * lc.CAPTURE_BEATS, tag)

    # Then a whole iteration, which must end
    tag = "whole"
    start_single(script, chain)
    finish(script, tag)
    script.read(H.SBD_REG_IRQ_STATUS, label=(tag, "irq"))
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "status"))
    return script


def check_small_gain(groups, check, windows):
    group = groups["align"]
    regs = group["regs"]
    z, y = lc.z_samples(group["words"][lc.MEM_Z]), lc.y_samples(group["words"][lc.MEM_Y])
    read, (G, d) = check_alignment(check, "align", regs, z, y)

    # A fit of about one LSB lies far below the bound, so the held value cannot decide it
    print(f"  info G fit {G * 2 ** 16:.2f} LSB, d fit {d:.2f}")
    check("align/model_gain_fails", abs(G) < am.GAIN_MIN / 2, f"fit {G * 2 ** 16:.2f} LSB")
    bits = regs["irq"] & li.ENGINE
    check("align/align_fail", bits == H.SBD_IRQ_ALIGN_FAIL, li.names(bits))
    check_fit_reset(check, "align", read)

    # Every capture of the same receiver fails the same way
    whole = groups["whole"]["regs"]
    bits = whole["irq"] & li.ENGINE
    check("whole/align_fail", bits == H.SBD_IRQ_ALIGN_FAIL, li.names(bits))
    check("whole/idle", whole["status"] & (H.SBD_SEQ_STATUS_BUSY | STATUS_STEP) == 0,
          f"SEQ_STATUS {whole['status']:08x}")


# Discard reasons that coincide

FIRST_CHAIN = 0
FIRST_TRY_HOLDOFF = 16
RAIL_END = 5000
DROPOUT_AFTER_START = 1000
DROPOUT_CYCLES = 64


def first_reason_stimulus(chain):
    beats, valid = loop.stimulus(chain)
    if chain == FIRST_CHAIN:
        beats = np.zeros_like(beats)
    return beats, valid


def first_reason_script():
    script = loop.Script()
    lr.configure(script)
    script.write(H.SBD_REG_RETRY, FIRST_TRY_HOLDOFF << H.SBD_RETRY_HOLDOFF_SHIFT | 1)
    arm_single(script, FIRST_CHAIN)

    # Zero drive under a rail window: clipping and low power together
    first = aligned_start(script, "clip", 4096)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
    finish_with_irq(script, "clip", FIRST_CHAIN)
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)

    # Zero drive with a dropout inside the capture: observation and low power
    second = aligned_start(script, "obs")
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
    finish_with_irq(script, "obs", FIRST_CHAIN)
    script.plusargs = ["+orx_rail_start=0", f"+orx_rail_cycles={first + RAIL_END}",
                       f"+orx_dropout_start={second + DROPOUT_AFTER_START}",
                       f"+orx_dropout_cycles={DROPOUT_CYCLES}"]
    return script


def check_first_reason(groups, check, windows):
    for tag, reason in (("clip", "clip"), ("obs", "obs")):
        regs = groups[tag]["regs"]
        bits = regs["irq"] & li.ENGINE
        check(f"{tag}/skipped", bits == H.SBD_IRQ_SKIPPED, li.names(bits))
        li.check_discards(check, tag, regs, {reason: 1})
        li.check_idle(check, tag, regs, 1 << FIRST_CHAIN)


# Low-power rule of the verify capture at its edge

EDGE_CHAIN = 2
EDGE_SEED = 94
EDGE_LEVEL = 6554
VERIFY_BEATS = 1454
VERIFY_SHIFT = 12
# Measured from the start, the verify capture before the commit begins about
# 193,700 cycles on and holds the input beats from 148 cycles before that
EDGE_CAPTURE_AT = 193_700
EDGE_MARGIN = 300


def edge_segment(start):
    """First and last input beat of the constant-power segment, as stimulus indices."""
    first = start + EDGE_CAPTURE_AT - sm.DP_LAT - EDGE_MARGIN
    return first, first + VERIFY_BEATS + 2 * EDGE_MARGIN


def edge_stimulus(start):
    """The drive signal with a tone at a quarter of the sample rate over the segment."""
    def stimulus(chain):
        beats, valid = loop.stimulus(chain)
        if chain == EDGE_CHAIN:
            first, last = edge_segment(start)
            index = np.arange(first, last) % loop.PERIOD
            tone = np.array([(1, 0), (0, 1), (-1, 0), (0, -1)]) * EDGE_LEVEL
            phase = (3 * index[:, None] + np.arange(3)) % 4
            beats = beats.copy()
            beats[index] = tone[phase]
        return beats, valid
    return stimulus


def edge_rule():
    return (3 * VERIFY_BEATS * EDGE_LEVEL ** 2) >> VERIFY_SHIFT


def power_edge_script():
    chain = EDGE_CHAIN
    script = loop.Script()
    lr.configure(script)
    script.write(H.SBD_REG_RETRY, H.SBD_RST_RETRY & H.SBD_RETRY_HOLDOFF_MASK | 1)
    lr.prepare_chain(script, chain, lc.coefficients(lc.RESET_TAPS, EDGE_SEED))
    script.write(H.SBD_REG_IRQ_ENABLE, li.ENGINE)
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_SINGLE | chain << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
    start = (script.cycle + 16384) & ~15
    script.stimulus = edge_stimulus(start)
    script.edge_start = start

    # At the rule value the capture is kept, and a stop in commit keeps it in the buffer
    for tag, limit, runs in (("at", edge_rule(), 0), ("above", edge_rule() + 1, 4)):
        script.write(H.SBD_REG_LOW_POWER, H.SBD_RST_LOW_POWER)
        script.write(H.SBD_REG_IRQ_STATUS, MAX32)
        lc.align_to_beat(script, start + runs * loop.PERIOD, (tag, "aligned"))
        script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
        wait_step(script, tag, H.SBD_STEP_GENERATE, "at_generate")
        script.write(H.SBD_REG_LOW_POWER, limit)
        wait_step(script, tag, H.SBD_STEP_VERIFY_BEFORE, "at_verify_before")
        script.read(H.SBD_REG_BEAT_COUNT, label=(tag, "verify_beat"))
        if tag == "at":
            wait_step(script, tag, H.SBD_STEP_COMMIT, "at_commit")
            stop_and_wait(script, tag)
            for name, addr in li.DISCARDS.items():
                script.read(addr, label=(tag, name))
                script.write(addr, 0)
            lc.read_memory(script, chain, lc.MEM_Z, 3 * VERIFY_BEATS, tag)
        else:
            finish_with_irq(script, tag, chain)
    return script


def check_power_edge(script):
    def analyse(groups, check, windows):
        start = script.edge_start
        first, last = edge_segment(start)
        beats, _ = script.stimulus(EDGE_CHAIN)
        drive = loop.model_drive(beats)
        power = (drive[..., 0] ** 2 + drive[..., 1] ** 2)
        inner = np.arange(first + EDGE_MARGIN // 2, last - EDGE_MARGIN // 2) % loop.PERIOD
        check("model/constant_power", np.all(power[inner] == EDGE_LEVEL ** 2),
              f"{int(np.sum(power[inner] != EDGE_LEVEL ** 2))} samples off the level")

        group = groups["at"]
        x = lc.capture_beats(group["words"][lc.MEM_Z])
        got = int(np.sum(x.astype(np.int64) ** 2)) >> VERIFY_SHIFT
        check("at/capture_on_segment", got == edge_rule(),
              f"capture gives {got}, rule value {edge_rule()}")
        li.check_discards(check, "at", group["regs"], {})

        regs = groups["above"]["regs"]
        print(f"  info verify before seen {regs['verify_beat'] - start - 4 * loop.PERIOD} "
              f"and {group['regs']['verify_beat'] - start} cycles after the starts")
        want = H.SBD_IRQ_ITER_DONE | H.SBD_IRQ_ROLLBACK | H.SBD_IRQ_SKIPPED
        bits = regs["irq"] & li.ENGINE
        check("above/rolled_back", bits == want, f"got {li.names(bits)}, want {li.names(want)}")
        li.check_discards(check, "above", regs, {"lowpwr": 1})
        li.check_idle(check, "above", regs, 1 << EDGE_CHAIN)
    return analyse


# Bypass set while the engine judges tables that are wrong

BYPASS_CHAIN = 2
BYPASS_SEED = 88
BYPASS_CAPTURES = 32
# Step that sets bypass (None before the start, 0 never) and step that clears it
BYPASS_RUNS = (("judged", 0, 0), ("bypassed", H.SBD_STEP_CORRELATE, 0),
               ("main_bypassed", None, H.SBD_STEP_GENERATE),
               ("after_bypassed", H.SBD_STEP_VERIFY_AFTER, 0))


def bypass_coefficients():
    """Good tables in use, and current coefficients with a strong compression."""
    good = lc.coefficients(lc.RESET_TAPS, BYPASS_SEED)
    wrong = good.copy()
    wrong[2] = -12000
    return good, wrong


def wrong_tables_script(chain):
    """Good tables in use, wrong current coefficients and no adaptation step."""
    good, wrong = bypass_coefficients()
    script = prepared_script(chain, good)
    lc.write_coefficients(script, chain, wrong)
    script.write(H.SBD_REG_MU, 0)
    return script


def check_model_worse(check, chain):
    """The model must find the wrong tables worse than the margin allows on every capture."""
    good, wrong = bypass_coefficients()
    model = lv.LoopModel(chain, noise_dbfs=-300.0, seed=BYPASS_SEED)
    rng = np.random.default_rng(BYPASS_SEED)
    levels = {}
    for name, coef in (("good", good), ("wrong", wrong)):
        model.use(*model.tables(coef)[:2])
        alignment = model.align(*model.capture(int(rng.integers(loop.PERIOD)), lc.CAPTURE_BEATS))
        levels[name] = np.array([lv.verify_level(model, rng, alignment)
                                 for _ in range(BYPASS_CAPTURES)])
    margin = 1 + H.SBD_RST_VERIFY_MARGIN / 2 ** 16
    ratio = levels["wrong"].min() / levels["good"].max()
    check("model/wrong_worse", ratio > margin, f"lowest wrong over highest good {ratio:.2f}")


def bypass_script():
    chain = BYPASS_CHAIN
    script = wrong_tables_script(chain)
    # The compare must judge the wrong tables here. Their compression moves
    # |g_k|/X_k past the reset STEADY_RHO in most captures, which would roll
    # the judged run back before the compare, so the check is off.
    script.write(H.SBD_REG_STEADY_RHO, 0)

    # Judged in traffic first, then with bypass set from correlate on, in the
    # main capture alone, and from verify after on
    for tag, set_at, clear_at in BYPASS_RUNS:
        if set_at is None:
            script.write(chain_reg(chain, "ACT_CTRL"), H.SBD_ACT_CTRL_BYPASS)
        start_single(script, chain)
        for step, value in ((set_at, H.SBD_ACT_CTRL_BYPASS), (clear_at, 0)):
            if step:
                wait_step(script, tag, step, f"at_{step}")
                script.write(chain_reg(chain, "ACT_CTRL"), value)
        finish_with_irq(script, tag, chain)
        lc.read_memory(script, chain, lc.MEM_CURRENT, 2 * am.COLUMNS, tag)
        script.write(chain_reg(chain, "ACT_CTRL"), 0)
        lcon.settle_and_dump(script, tag, chain)
    return script


def check_bypass(groups, check, windows):
    good, wrong = bypass_coefficients()

    check_model_worse(check, BYPASS_CHAIN)

    # Every try of a verify capture in bypass sees bypassed beats and is
    # discarded under the TDD rule, so the iteration rolls back and skips.
    # Bypass in the main capture alone changes nothing.
    rolled = H.SBD_IRQ_ITER_DONE | H.SBD_IRQ_ROLLBACK
    skipped = (rolled | H.SBD_IRQ_SKIPPED, {"tdd": li.DEFAULT_TRIES}, 1 << BYPASS_CHAIN)
    outcomes = {"judged": (rolled, {}, 0), "bypassed": skipped,
                "main_bypassed": (rolled, {}, 0), "after_bypassed": skipped}
    for tag, (want, discards, skipped) in outcomes.items():
        regs = groups[tag]["regs"]
        bits = regs["irq"] & li.ENGINE
        check(f"{tag}/rollback", bits == want, f"got {li.names(bits)}, want {li.names(want)}")
        li.check_discards(check, tag, regs, discards)
        li.check_idle(check, tag, regs, skipped)
        current = lc.coefficient_values(groups[tag]["words"][lc.MEM_CURRENT])
        check(f"{tag}/coefficients", np.array_equal(current, wrong),
              lc.first_difference(current, wrong))
        lcon.check_dac(check, tag, windows.get(tag), BYPASS_CHAIN, good, wrong)


# Shadow bank after a stop in generate and after a rollback

SHADOW_CHAIN = 2
# Far enough ahead that the commit is still pending when the case ends
FAR_POINT = 0x40000000
PENDING_TIMEOUT = 4000


def shadow_script():
    chain = SHADOW_CHAIN
    good, _ = bypass_coefficients()
    status = chain_reg(chain, "ACT_STATUS")
    ctrl = chain_reg(chain, "ACT_CTRL")
    script = wrong_tables_script(chain)

    # Stop in generate, then a software commit of the dropped bank
    tag = "stopped"
    start_single(script, chain)
    wait_step(script, tag, H.SBD_STEP_GENERATE, "at_generate")
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_STOP)
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "stopping"))
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, lc.IDLE_TIMEOUT,
                label=(tag, "idle"))
    script.read(H.SBD_REG_IRQ_STATUS, label=(tag, "irq"))
    script.read(status, label=(tag, "act_status"))
    script.write(chain_reg(chain, "COMMIT_BEAT"), 0)
    script.write(chain_reg(chain, "COMMIT"), 0, err=True)
    script.read(status, label=(tag, "act_refused"))
    lcon.settle_and_dump(script, tag, chain)

    # Good tables into the shadow bank again
    loop.load_tables(script, chain, *lc.chain_tables(good, lc.RESET_TAPS, 0))
    script.read(status, label=(tag, "act_reloaded"))

    # Rolled back by the verify
    tag = "rollback"
    start_single(script, chain)
    wait_step(script, tag, H.SBD_STEP_VERIFY_AFTER, "at_verify_after")
    script.read(status, label=(tag, "act_verify_after"))
    finish_with_irq(script, tag, chain)
    script.write(chain_reg(chain, "COMMIT"), 0, err=True)
    script.read(status, label=(tag, "act_refused"))

    # In bypass the commit is taken, and bypass then stays on
    script.write(ctrl, H.SBD_ACT_CTRL_BYPASS)
    script.write(chain_reg(chain, "COMMIT"), 0)
    script.wait(status, ACT_PENDING, 0, PENDING_TIMEOUT, label=(tag, "swapped"))
    script.read(status, label=(tag, "act_swapped"))
    script.write(ctrl, 0, err=True)
    script.read(ctrl, MAX32, H.SBD_ACT_CTRL_BYPASS)
    script.write(chain_reg(chain, "COMMIT"), 0)
    script.wait(status, ACT_PENDING, 0, PENDING_TIMEOUT, label=(tag, "back"))
    script.read(status, label=(tag, "act_back"))
    script.write(ctrl, 0)
    script.read(ctrl, MAX32, 0)
    lcon.settle_and_dump(script, tag, chain)

    # Bypass cannot be cleared ahead of a swap to the dropped bank
    tag = "ahead"
    script.write(ctrl, H.SBD_ACT_CTRL_BYPASS)
    script.write(chain_reg(chain, "COMMIT_BEAT"), FAR_POINT)
    script.write(chain_reg(chain, "COMMIT"), 0)
    script.read(status, label=(tag, "act_pending"))
    script.write(ctrl, 0, err=True)
    script.read(ctrl, MAX32, H.SBD_ACT_CTRL_BYPASS)
    return script


def check_shadow(groups, check, windows):
    good, wrong = bypass_coefficients()
    bank = H.SBD_ACT_STATUS_BANK
    loaded0, loaded1 = H.SBD_ACT_STATUS_LOADED0, H.SBD_ACT_STATUS_LOADED1

    # Bank 1 is in use after prepare_chain, and bank 0 is the shadow bank
    want = {
        "stopped": {"act_status": bank | loaded1, "act_refused": bank | loaded1,
                    "act_reloaded": bank | loaded0 | loaded1},
        "rollback": {"act_verify_after": loaded0 | loaded1, "act_status": bank | loaded1,
                     "act_refused": bank | loaded1, "act_swapped": loaded1,
                     "act_back": bank | loaded1},
        "ahead": {"act_pending": ACT_PENDING | bank | loaded1},
    }
    for tag, reads in want.items():
        regs = groups[tag]["regs"]
        for name, value in reads.items():
            check(f"{tag}/{name}", regs[name] & 0xF == value,
                  f"ACT_STATUS {regs[name]:x}, want {value:x}")

    regs = groups["stopped"]["regs"]
    stopping = regs["stopping"]
    check("stopped/stop_in_generate", stopping & H.SBD_SEQ_STATUS_STOP
          and stopping & STATUS_STEP == H.SBD_STEP_GENERATE, f"SEQ_STATUS {stopping:08x}")
    bits = regs["irq"] & li.ENGINE
    check("stopped/no_iter_done", not bits & H.SBD_IRQ_ITER_DONE, li.names(bits))

    regs = groups["rollback"]["regs"]
    bits = regs["irq"] & li.ENGINE
    want_bits = H.SBD_IRQ_ITER_DONE | H.SBD_IRQ_ROLLBACK
    check("rollback/rolled_back", bits == want_bits,
          f"got {li.names(bits)}, want {li.names(want_bits)}")
    for tag in ("stopped", "rollback"):
        lcon.check_dac(check, tag, windows.get(tag), SHADOW_CHAIN, good, wrong)


# Feedback step inside the verify capture before the commit

STEP_CHAIN = 1
# The verify capture before the commit starts about 10 cycles after its step
# is entered (193,685 beats from the start), so this window of 200 cycles
# lies on its beats 300 to 500, as a stopped run showed in the y buffer
STEP_BURST_FROM = 194_000
STEP_BURST_CYCLES = 200
STEP_PLUSARGS = ["+orx_burst_db=-10", f"+orx_burst_cycles={STEP_BURST_CYCLES}"]


def feedback_step_script():
    chain = STEP_CHAIN
    script = wrong_tables_script(chain)
    start = arm_single_aligned(script, chain)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
    script.burst = (start + STEP_BURST_FROM, start + STEP_BURST_FROM + STEP_BURST_CYCLES)
    script.plusargs = [f"+orx_burst_start={script.burst[0]}"]
    for step, name in ((H.SBD_STEP_VERIFY_BEFORE, "verify_before"),
                       (H.SBD_STEP_COMMIT, "commit")):
        wait_step(script, "run", step, f"at_{name}")
        script.read(H.SBD_REG_BEAT_COUNT, label=("run", f"{name}_beat"))
    script.read(H.SBD_REG_DISCARD_UNSTEADY, label=("run", "unsteady_at_commit"))
    finish_with_irq(script, "run", chain)

    # The verify capture after the commit is the last one, so the buffers still hold it
    for name, addr in lc.ALIGN_REGS.items():
        script.read(addr, label=("after", name))
    for memory in (H.SBD_MEM_Z, H.SBD_MEM_Y):
        lc.read_memory(script, chain, memory, 3 * am.VERIFY_BEATS, "after")
    lcon.settle_and_dump(script, "final", chain)
    return script


def model_unsteady(check, tag, group):
    """Steadiness verdict of the model on the verify capture left in the buffers.

    The model fits gain, DC and reciprocal to the buffers itself. Only the
    delay and fraction of the main capture are taken from the read-back,
    because the main capture is gone by then.
    """
    regs = group["regs"]
    x = lv.complex_samples(lc.capture_beats(group["words"][H.SBD_MEM_Z]))
    y = lc.y_samples(group["words"][H.SBD_MEM_Y])
    delay = regs["align_delay"]
    _, h = am.farrow_coefs(delay >> H.SBD_ALIGN_DELAY_FRAC_SHIFT)
    read = np.array([lc.signed(regs[f"farrow{k}"], 32) for k in range(4)], np.int64)
    check(f"{tag}/farrow_taps", np.array_equal(read, h), f"read {read}, from the fraction {h}")
    y1 = am.farrow(y, delay & H.SBD_ALIGN_DELAY_INT_MASK, h)
    ytilde = lv.reader_from_fit(x, y1, am.VERIFY_WINDOW)
    g, X = am.steadiness_sums(ytilde[am.VERIFY_WINDOW], x[am.VERIFY_WINDOW])
    ratio = am.steadiness_ratio(g, X)
    print(f"  {tag}: largest |g_k|/X_k {ratio:.4f}, STEADY_RHO "
          f"{H.SBD_RST_STEADY_RHO / 2 ** 16:.4f}")
    return am.unsteady(g, X, H.SBD_RST_STEADY_RHO)


def check_feedback_step(script):
    def analyse(groups, check, windows):
        regs = groups["run"]["regs"]
        first, last = script.burst
        check("run/burst_in_verify_before",
              regs["verify_before_beat"] < first and last < regs["commit_beat"],
              f"verify before from beat {regs['verify_before_beat']}, commit from "
              f"{regs['commit_beat']}, burst {first} to {last}")
        # The disturbed try counts before the commit, and the capture after it
        # when the model finds that one unsteady as well. No capture rule fires.
        after = int(model_unsteady(check, "after", groups["after"]))
        check("run/unsteady_before_commit", regs["unsteady_at_commit"] == 1,
              f"DISCARD_UNSTEADY {regs['unsteady_at_commit']} at the commit, want 1")
        li.check_discards(check, "run", regs, {"unsteady": 1 + after})
        check_model_worse(check, STEP_CHAIN)
        bits = regs["irq"] & li.ENGINE
        check("run/rollback", bits == H.SBD_IRQ_ITER_DONE | H.SBD_IRQ_ROLLBACK, li.names(bits))
        good, wrong = bypass_coefficients()
        lcon.check_dac(check, "final", windows.get("final"), STEP_CHAIN, good, wrong)
    return analyse


# Stops before a software commit

def stop_in_wait(script, chain, tag, registers):
    """Stop at once, then read the registers given, ACT_STATUS, the beat, discards and the bank."""
    li.stop_at_once(script, tag)
    for name, addr in registers + [("act_status", chain_reg(chain, "ACT_STATUS")),
                                   ("beat", H.SBD_REG_BEAT_COUNT)]:
        script.read(addr, label=(tag, name))
    for name, addr in li.DISCARDS.items():
        script.read(addr, label=(tag, name))
    lc.read_memory(script, chain, lc.MEM_CURRENT, 2 * am.COLUMNS, tag)


def read_swap(script, chain, point, timeout):
    # Setup phases in cycles P, P + 2 and P + 4 around the point P
    tag = "swap"
    offset = lc.align_to_beat(script, point - 64, (tag, "aligned"), timeout)
    script.at(point + 1 - offset)
    for name in ("at_point", "after_bank", "after_pending"):
        script.read(chain_reg(chain, "ACT_STATUS"), label=(tag, name))
    script.read(H.SBD_REG_IRQ_STATUS, label=(tag, "irq"))
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "status"))


def check_swap(check, swap, bank, chain):
    """ACT_STATUS around the point of a software commit on bank, with no late commit or event."""
    want = {"at_point": ACT_PENDING | ACT_LOADED | bank,
            "after_bank": ACT_PENDING | ACT_LOADED | (bank ^ 1),
            "after_pending": ACT_LOADED | (bank ^ 1)}
    for name, value in want.items():
        check(f"swap/{name}", swap[name] & 0xF == value,
              f"ACT_STATUS {swap[name]:x}, want {value:x}")
    late = swap["irq"] & H.SBD_IRQ_LATE_COMMIT(chain)
    check("swap/not_late", not late, f"IRQ_STATUS {swap['irq']:08x}")
    engine = swap["irq"] & li.ENGINE
    check("swap/no_event", engine == 0, li.names(engine))


# Stop while a software commit far ahead holds the capture back

WAIT_CHAIN = 3
WAIT_SEED = 89
WAIT_POINT = 100_000
# An unheld capture ends within 4,000 beats of the start
WAIT_HELD = 90_000


def commit_wait_script():
    chain = WAIT_CHAIN
    script = prepared_script(chain, lc.coefficients(lc.RESET_TAPS, WAIT_SEED))
    start = arm_single_aligned(script, chain)
    point = start + WAIT_POINT
    script.points = {"point": point}
    tag = "run"
    script.write(chain_reg(chain, "COMMIT_BEAT"), point)
    script.write(chain_reg(chain, "COMMIT"), 0)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)

    # Still waiting late in the hold, then stopped there
    script.at(script.cycle + WAIT_HELD)
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "waiting"))
    script.read(H.SBD_REG_BEAT_COUNT, label=(tag, "waiting_beat"))
    stop_in_wait(script, chain, tag, [("irq", H.SBD_REG_IRQ_STATUS),
                                      ("status", H.SBD_REG_SEQ_STATUS)])
    read_swap(script, chain, point, 2 * WAIT_POINT)
    return script


def check_commit_wait(script):
    def analyse(groups, check, windows):
        group = groups["run"]
        regs = group["regs"]
        point = script.points["point"]

        # No capture try while the commit is pending
        waiting = regs["waiting"]
        check_step(check, "run/held_in_capture", waiting, H.SBD_STEP_CAPTURE)
        check("run/held_before_point", regs["waiting_beat"] < point,
              f"read at beat {regs['waiting_beat']}, point {point}")
        li.check_discards(check, "run", regs, {})

        # The stop ends the wait as a stop before the commit
        li.check_stop_at_once(check, "run", regs, H.SBD_STEP_CAPTURE, "capture")
        li.check_idle(check, "run", regs)
        bits = regs["irq"] & li.ENGINE
        check("run/no_event", bits == 0, li.names(bits))
        act = regs["act_status"]
        check("run/commit_still_pending",
              act & (ACT_PENDING | ACT_LOADED) == ACT_PENDING | ACT_LOADED and regs["beat"] < point,
              f"ACT_STATUS {act:x} at beat {regs['beat']}")
        old = lc.coefficients(lc.RESET_TAPS, WAIT_SEED)
        current = lc.coefficient_values(group["words"][lc.MEM_CURRENT])
        check("run/coefficients", np.array_equal(current, old), lc.first_difference(current, old))

        # The software commit swaps exactly at its own point
        swap = groups["swap"]["regs"]
        check_swap(check, swap, act & H.SBD_ACT_STATUS_BANK, WAIT_CHAIN)
        li.check_idle(check, "swap", swap)
    return analyse


# Initialise while a software commit is pending

INIT_PENDING_CHAIN = 1
INIT_PENDING_SEEDS = (90, 91)
INIT_PENDING_POINT = 50_000


def init_pending_script():
    chain = INIT_PENDING_CHAIN
    old, new = (lc.coefficients(lc.RESET_TAPS, seed) for seed in INIT_PENDING_SEEDS)
    script = prepared_script(chain, old)
    lc.write_coefficients(script, chain, new)
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)
    start = aligned_start(script, "init")
    script.points = {"point": start + INIT_PENDING_POINT}
    script.write(chain_reg(chain, "COMMIT_BEAT"), start + INIT_PENDING_POINT)
    script.write(chain_reg(chain, "COMMIT"), 0)
    script.write(H.SBD_REG_SEQ_CTRL, chain << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_INIT)
    script.read(H.SBD_REG_SEQ_STATUS, label=("init", "started"))
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0,
                INIT_PENDING_POINT + lc.IDLE_TIMEOUT, label=("init", "idle"))
    script.read(H.SBD_REG_BEAT_COUNT, label=("init", "idle_beat"))
    script.read(chain_reg(chain, "ACT_STATUS"), label=("init", "act_status"))
    script.write(chain_reg(chain, "ACT_CTRL"), 0)
    dump_both_banks(script, chain)
    script.read(H.SBD_REG_IRQ_STATUS, label=("second", "irq"))
    return script


def check_init_pending(script):
    def analyse(groups, check, windows):
        regs = groups["init"]["regs"]
        started = regs["started"]
        check("init/started", started & H.SBD_SEQ_STATUS_BUSY
              and started & STATUS_STEP == H.SBD_STEP_INIT, f"SEQ_STATUS {started:08x}")
        print(f"  info idle at beat {regs['idle_beat']}, software point {script.points['point']}")
        act = regs["act_status"]
        check("init/both_loaded", act & (ACT_LOADED | ACT_PENDING) == ACT_LOADED,
              f"ACT_STATUS {act:x}")
        old, new = (lc.coefficients(lc.RESET_TAPS, seed) for seed in INIT_PENDING_SEEDS)
        check_both_banks(check, groups, windows, INIT_PENDING_CHAIN, new, old)
    return analyse


# Gain limit of zero

LIMIT_CHAIN = 0
LIMIT_SEED = 92
LIMIT_DUMP = 512


def limit_zero_script():
    chain = LIMIT_CHAIN
    script = prepared_script(chain, lc.coefficients(lc.RESET_TAPS, LIMIT_SEED))
    script.write(chain_reg(chain, "GAIN_LIMIT"), 0)
    start_single(script, chain)
    wait_step(script, "run", H.SBD_STEP_VERIFY_AFTER, "at_verify_after")
    script.dump(LIMIT_DUMP, 1 << chain, "zero")
    script.read(H.SBD_REG_SEQ_STATUS, label=("run", "after_dump"))
    finish(script, "run")
    final_dump(script, chain)
    return script


def check_limit_zero(groups, check, windows):
    after = groups["run"]["regs"]["after_dump"]
    check_step(check, "run/dump_in_verify_after", after, H.SBD_STEP_VERIFY_AFTER)
    window = windows.get("zero")
    if window is None or not window["complete"]:
        check("zero/dump", False, "dump window missing")
    else:
        valid, dac, _ = window["chains"][LIMIT_CHAIN]
        check("zero/dac_zero", valid.all() and not dac.any(),
              f"{int(np.any(dac != 0, axis=(1, 2)).sum())} of {len(dac)} beats non-zero")
    final = groups["final"]
    bits = final["regs"]["irq"] & li.ENGINE
    check("final/rollback", bits == H.SBD_IRQ_ITER_DONE | H.SBD_IRQ_ROLLBACK, li.names(bits))
    check_final(check, "final", final, windows.get("final"), LIMIT_CHAIN,
                lc.coefficients(lc.RESET_TAPS, LIMIT_SEED))


# Engine commit point set by COMMIT_LEAD

LEAD_CHAIN = 3
LEAD_SEED = 93
LEADS = (256, 100)
# The commit step is seen up to one poll after it begins
POLL = 16
LEAD_SLACK = 48


def lead_script():
    chain = LEAD_CHAIN
    script = prepared_script(chain, lc.coefficients(lc.RESET_TAPS, LEAD_SEED))
    for lead in LEADS:
        tag = f"lead{lead}"
        script.write(H.SBD_REG_COMMIT_LEAD, lead)
        start_single(script, chain)
        wait_step(script, tag, H.SBD_STEP_COMMIT, "at_commit")
        for index in range((lead + LEAD_SLACK) // 2 + POLL):
            script.read(chain_reg(chain, "ACT_STATUS"), label=(tag, f"act{index}"))
        finish(script, tag)
        script.read(H.SBD_REG_IRQ_STATUS, label=(tag, "irq"))
        script.write(H.SBD_REG_IRQ_STATUS, MAX32)
    return script


def check_lead(groups, check, windows):
    delays = {}
    for lead in LEADS:
        tag = f"lead{lead}"
        group = groups[tag]
        seen = group["cycles"]["at_commit"]
        reads = sorted((group["cycles"][name], value) for name, value in group["regs"].items()
                       if name.startswith("act"))
        flips = [cycle for (cycle, value), (_, before) in zip(reads[1:], reads)
                 if (value ^ before) & H.SBD_ACT_STATUS_BANK]
        bits = group["regs"]["irq"]
        check(f"{tag}/iter_done", bits & H.SBD_IRQ_ITER_DONE, li.names(bits & li.ENGINE))
        check(f"{tag}/not_late", not bits & H.SBD_IRQ_LATE_COMMIT(LEAD_CHAIN), f"{bits:08x}")
        if not flips:
            check(f"{tag}/swap_seen", False, f"no bank change within {reads[-1][0] - seen} cycles")
            continue
        delays[lead] = flips[0] - seen
        check(f"{tag}/swap_time", lead - POLL <= delays[lead] <= lead + LEAD_SLACK,
              f"bank changed {delays[lead]} cycles after the commit step was seen")
    if len(delays) == len(LEADS):
        step = delays[LEADS[0]] - delays[LEADS[1]]
        want = LEADS[0] - LEADS[1]
        check("lead/difference", abs(step - want) <= POLL,
              f"{step} cycles between the two swaps, leads differ by {want}")


# Continuous mode with an empty mask

MASK_CHAIN = 2
MASK_SEED = 85
MASK_LOOK = 2048
MASK_SELECT = 4 * H.SBD_RST_SETTLE


def empty_mask_script():
    script = prepared_script(MASK_CHAIN, lc.coefficients(lc.RESET_TAPS, MASK_SEED))
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)
    script.write(H.SBD_REG_IRQ_ENABLE, li.ENGINE)
    # A start in idle mode
    script.write(H.SBD_REG_SEQ_CTRL, MASK_CHAIN << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
    script.at(script.cycle + MASK_LOOK)
    script.read(H.SBD_REG_SEQ_STATUS, label=("idle_mode", "later"))
    stop_and_wait(script, "idle_mode")
    script.read(H.SBD_REG_IRQ_STATUS, label=("idle_mode", "irq"))

    tag = "run"
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_CONTINUOUS)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "started"))
    script.at(script.cycle + MASK_LOOK)
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "later"))
    script.read(H.SBD_REG_IRQ_STATUS, label=(tag, "irq_later"))

    # A mask written now starts nothing either
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_CONTINUOUS
                 | 1 << (H.SBD_SEQ_CTRL_MASK_SHIFT + MASK_CHAIN))
    script.at(script.cycle + MASK_SELECT)
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "picked"))
    stop_and_wait(script, tag)
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "status"))
    script.read(H.SBD_REG_IRQ_STATUS, label=(tag, "irq"))
    lc.read_memory(script, MASK_CHAIN, lc.MEM_CURRENT, 2 * am.COLUMNS, tag)
    return script


def check_empty_mask(groups, check, windows):
    idle_mode = groups["idle_mode"]["regs"]
    busy = H.SBD_SEQ_STATUS_BUSY
    # A start with nothing to run is ignored, so the engine never leaves idle
    check("idle_mode/stays_idle", idle_mode["later"] & (busy | STATUS_STEP) == 0,
          f"SEQ_STATUS {idle_mode['later']:08x} after a start in idle mode")
    check("idle_mode/no_event", idle_mode["irq"] & li.ENGINE == 0, li.names(idle_mode["irq"]))
    group = groups["run"]
    regs = group["regs"]
    check("run/nothing_raised", regs["irq_later"] & li.ENGINE == 0, li.names(regs["irq_later"]))
    for name in ("started", "later", "picked"):
        check(f"run/stays_idle_{name}", regs[name] & (busy | STATUS_STEP) == 0,
              f"SEQ_STATUS {regs[name]:08x}")
    check("run/idle", regs["status"] & (busy | STATUS_STEP | H.SBD_SEQ_STATUS_STOP) == 0,
          f"SEQ_STATUS {regs['status']:08x}")
    check("run/no_event", regs["irq"] & li.ENGINE == 0, li.names(regs["irq"]))
    old = lc.coefficients(lc.RESET_TAPS, MASK_SEED)
    current = lc.coefficient_values(group["words"][lc.MEM_CURRENT])
    check("run/coefficients", np.array_equal(current, old), lc.first_difference(current, old))


# Initialise on coefficients away from identity

INIT_CHAIN = 3
INIT_SEED = 86


def init_script():
    chain = INIT_CHAIN
    coef = lcon.old_coefficients()
    script = loop.Script()
    lr.configure(script)
    lc.write_coefficients(script, chain, coef)
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)
    script.write(H.SBD_REG_SEQ_CTRL, chain << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_INIT)
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, lc.IDLE_TIMEOUT,
                label=("init", "idle"))
    script.read(chain_reg(chain, "ACT_STATUS"), label=("init", "act_status"))
    script.read(chain_reg(chain, "ACT_CTRL"), label=("init", "act_ctrl"))
    script.write(chain_reg(chain, "ACT_CTRL"), 0)
    script.read(chain_reg(chain, "ACT_CTRL"), MAX32, 0)
    dump_both_banks(script, chain)
    script.read(chain_reg(chain, "ACT_STATUS"), label=("second", "act_status"))
    script.read(H.SBD_REG_IRQ_STATUS, label=("second", "irq"))
    return script


def check_init(groups, check, windows):
    regs = groups["init"]["regs"]
    act = regs["act_status"]
    check("init/both_loaded", act & (ACT_LOADED | ACT_PENDING) == ACT_LOADED,
          f"ACT_STATUS {act:x}")
    print(f"  info ACT_CTRL {regs['act_ctrl']:x} after initialise")
    first = act & H.SBD_ACT_STATUS_BANK
    second = groups["second"]["regs"]["act_status"] & H.SBD_ACT_STATUS_BANK
    check("second/swapped", second != first, f"bank {first} then {second}")
    check_both_banks(check, groups, windows, INIT_CHAIN, lcon.old_coefficients(),
                     lc.coefficients(lc.RESET_TAPS, INIT_SEED))


CASES = {
    "guard_commit_steps": (steps_script, lambda script: check_steps, lc.QUIET_RECEIVER),
    "guard_commit_pending": (pending_script, check_pending, lc.QUIET_RECEIVER),
    "guard_zero_gain": (zero_gain_script, lambda script: check_zero_gain,
                        lc.QUIET_RECEIVER + DC_PLUSARGS + ["+orx_burst_start=0",
                                                           f"+orx_burst_cycles={LONG_WINDOW}"]),
    "guard_verify_zero_gain": (verify_zero_script, check_verify_zero,
                               lc.QUIET_RECEIVER + DC_PLUSARGS),
    "guard_small_gain": (small_gain_script, lambda script: check_small_gain, SMALL_PLUSARGS),
    "guard_first_reason": (first_reason_script, lambda script: check_first_reason,
                           lc.QUIET_RECEIVER, first_reason_stimulus),
    "guard_bypass_verify": (bypass_script, lambda script: check_bypass, lc.QUIET_RECEIVER),
    "guard_shadow_dropped": (shadow_script, lambda script: check_shadow, lc.QUIET_RECEIVER),
    "guard_feedback_step": (feedback_step_script, check_feedback_step,
                            lc.QUIET_RECEIVER + STEP_PLUSARGS),
    "guard_commit_wait": (commit_wait_script, check_commit_wait, lc.QUIET_RECEIVER),
    "guard_init_pending": (init_pending_script, check_init_pending, lc.QUIET_RECEIVER),
    "guard_gain_limit_zero": (limit_zero_script, lambda script: check_limit_zero,
                              lc.QUIET_RECEIVER),
    "guard_commit_lead": (lead_script, lambda script: check_lead, lc.QUIET_RECEIVER),
    "guard_verify_power_edge": (power_edge_script, check_power_edge, lc.QUIET_RECEIVER),
    "guard_empty_mask": (empty_mask_script, lambda script: check_empty_mask, lc.QUIET_RECEIVER),
    "guard_initialise": (init_script, lambda script: check_init, lc.QUIET_RECEIVER),
}


def run_case(binary, name):
    make_script, make_checker, plusargs, *stimulus = CASES[name]
    script = make_script()
    checker = make_checker(script)
    plusargs = plusargs + getattr(script, "plusargs", [])
    if hasattr(script, "stimulus"):
        stimulus = [script.stimulus]

    def analyse(groups, check, folder):
        checker(groups, check, dict(zip(script.dump_tags, loop.read_dumps(folder))))

    return lc.run_script(binary, name, script, analyse, *stimulus, plusargs=plusargs)


# Stop while generate waits for a software commit far ahead

STOP_CHAIN = 2
STOP_SEED = 95
STOP_LANE = 1
# Generate begins about 192,100 beats after the start, so the point lies
# about 208,000 beats past the stop
STOP_POINT = 400_000


def commit_stop_script():
    chain = STOP_CHAIN
    script = loop.Script()
    lr.configure(script)
    lr.prepare_chain(script, chain, lc.coefficients(lc.RESET_TAPS, STOP_SEED))
    start = arm_single_aligned(script, chain)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
    point = start + STOP_POINT
    script.points = {"point": point}

    tag = "run"
    wait_step(script, tag, H.SBD_STEP_SOLVE, "at_solve")
    script.write(chain_reg(chain, "COMMIT_BEAT"), point)
    script.write(chain_reg(chain, "COMMIT"), STOP_LANE)
    script.read(chain_reg(chain, "ACT_STATUS"), label=(tag, "act_commit"))
    wait_step(script, tag, H.SBD_STEP_GENERATE, "at_generate")
    script.read(H.SBD_REG_BEAT_COUNT, label=(tag, "gen_beat"))
    script.read(chain_reg(chain, "ACT_STATUS"), label=(tag, "act_generate"))

    stop_in_wait(script, chain, tag, [("irq", H.SBD_REG_IRQ_STATUS)])
    lc.read_memory(script, chain, lc.MEM_PENDING, 2 * am.COLUMNS, tag)
    read_swap(script, chain, point, 2 * STOP_POINT)
    lcon.settle_and_dump(script, "final", chain)
    return script


def check_commit_stop(script):
    def analyse(groups, check, windows):
        regs = groups["run"]["regs"]
        point = script.points["point"]
        check("run/commit_taken", regs["act_commit"] & ACT_PENDING,
              f"ACT_STATUS {regs['act_commit']:x} after the COMMIT write")
        gen = regs["gen_beat"]
        check("run/pending_at_generate", regs["act_generate"] & ACT_PENDING and gen < point,
              f"ACT_STATUS {regs['act_generate']:x} at beat {gen}, point {point}")

        # The stop lands in the wait and busy clears by C + 3
        li.check_stop_at_once(check, "run", regs, H.SBD_STEP_GENERATE, "generate")

        # A stop before the commit: no event, the tables in use and the software commit kept
        bits = regs["irq"] & li.ENGINE
        check("run/no_event", bits == 0, li.names(bits))
        li.check_discards(check, "run", regs, {})
        act = regs["act_status"]
        check("run/commit_still_pending",
              act & (ACT_PENDING | ACT_LOADED) == ACT_PENDING | ACT_LOADED and regs["beat"] < point,
              f"ACT_STATUS {act:x} at beat {regs['beat']}")
        old = lc.coefficients(lc.RESET_TAPS, STOP_SEED)
        words = groups["run"]["words"]
        current = lc.coefficient_values(words[lc.MEM_CURRENT])
        pending = lc.coefficient_values(words[lc.MEM_PENDING])
        check("run/current_kept", np.array_equal(current, old), lc.first_difference(current, old))

        # The software commit swaps exactly at its own point
        swap = groups["swap"]["regs"]
        check_swap(check, swap, act & H.SBD_ACT_STATUS_BANK, STOP_CHAIN)
        quiet = (H.SBD_SEQ_STATUS_BUSY | STATUS_STEP | H.SBD_SEQ_STATUS_STOP
                 | H.SBD_SEQ_STATUS_SKIP_MASK)
        check("swap/idle", swap["status"] & quiet == 0, f"SEQ_STATUS {swap['status']:08x}")
        lcon.check_dac(check, "final", windows.get("final"), STOP_CHAIN, old, pending)
    return analyse


CASES["guard_commit_stop"] = (commit_stop_script, check_commit_stop, lc.QUIET_RECEIVER)


if __name__ == "__main__":
    sys.exit(lc.main(__doc__, CASES, run_case))
