#!/usr/bin/env python3
"""Closed-loop cases for a stop in the waits of an iteration and at its step boundaries."""
import os
import sys

import numpy as np

import loop
import loop_cases as lc
import loop_control as lcon
import loop_irq as li
import loop_reset as lr
from cases_header import load_header
from loop_irq import chain_reg, wait_step

sm = loop.sm
H = load_header()
MAX32 = 0xFFFFFFFF

STEP = H.SBD_SEQ_STATUS_STEP_MASK
BUSY = H.SBD_SEQ_STATUS_BUSY
STOP = H.SBD_SEQ_STATUS_STOP
BANK = H.SBD_ACT_STATUS_BANK
PENDING = H.SBD_ACT_STATUS_PENDING
LOADED = H.SBD_ACT_STATUS_LOADED0 | H.SBD_ACT_STATUS_LOADED1
# prepare_chain leaves bank 1 active with both banks loaded
PREPARED = BANK | LOADED
# Bank 1 active, the shadow bank 0 dropped by the iteration
DROPPED = BANK | H.SBD_ACT_STATUS_LOADED1
# Beats on m_dac_data carry the name of the cycle 11 earlier
NAME_TO_DAC = sm.DP_LAT - sm.ACT_NAME_OFS
HOLDOFF = 4096
TRIES = H.SBD_RST_RETRY & H.SBD_RETRY_TRIES_MASK
SAMPLE_WORDS = 6
POLL = 16


def prepared_script(chain, seed):
    script = loop.Script()
    lr.configure(script)
    lr.prepare_chain(script, chain, lc.coefficients(lc.RESET_TAPS, seed))
    for addr in li.DISCARDS.values():
        script.write(addr, 0)
    return script


def arm(script, chain):
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)
    script.write(H.SBD_REG_IRQ_ENABLE, li.ENGINE)
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_SINGLE | chain << H.SBD_SEQ_CTRL_CHAIN_SHIFT)


def start(script):
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)


def wait_idle(script, tag, timeout=lc.STEP_TIMEOUT):
    script.wait(H.SBD_REG_SEQ_STATUS, BUSY, 0, timeout, label=(tag, "idle"))


def closing_reads(script, tag, chain):
    for name, addr in (("irq", H.SBD_REG_IRQ_STATUS), ("status", H.SBD_REG_SEQ_STATUS),
                       ("iter_cycles", H.SBD_REG_ITER_CYCLES),
                       ("act_status", chain_reg(chain, "ACT_STATUS"))):
        script.read(addr, label=(tag, name))
    for name, addr in li.DISCARDS.items():
        script.read(addr, label=(tag, name))
        script.write(addr, 0)


def coefficient_reads(script, tag, chain):
    for memory in (H.SBD_MEM_COEF, H.SBD_MEM_PREV, H.SBD_MEM_PENDING):
        lc.read_memory(script, chain, memory, 2 * lc.am.COLUMNS, tag)


def final_reads(script, tag, chain):
    closing_reads(script, tag, chain)
    coefficient_reads(script, tag, chain)
    lcon.settle_and_dump(script, "final", chain)


def status_text(value):
    return f"SEQ_STATUS {value:08x}"


def check_pending_in(check, tag, value, step):
    check(f"{tag}/stop_pending_in_step", value & STOP and value & (BUSY | STEP) == BUSY | step,
          f"{status_text(value)}, want step {step} with the stop pending")


def check_outcome(check, tag, regs, words, old, bits, act=DROPPED, iter_done=False,
                  discards=None, skipped=0):
    """Engine bits, ITER_CYCLES, banks and coefficients at the end of a stopped iteration."""
    got = regs["irq"] & li.ENGINE
    check(f"{tag}/engine_bits", got == bits, f"got {li.names(got)}, want {li.names(bits)}")
    cycles = regs["iter_cycles"]
    if iter_done:
        check(f"{tag}/iter_cycles", 0 < cycles <= lc.ITER_BUDGET, f"ITER_CYCLES {cycles}")
    else:
        check(f"{tag}/iter_cycles", cycles == 0, f"ITER_CYCLES {cycles}, want unchanged 0")
    li.check_idle(check, tag, regs, skipped)
    li.check_discards(check, tag, regs, discards or {})
    check(f"{tag}/act_status", regs["act_status"] & 0xF == act,
          f"ACT_STATUS {regs['act_status']:x}, want {act:x}")
    current = lc.coefficient_values(words[H.SBD_MEM_COEF])
    check(f"{tag}/current_old", np.array_equal(current, old), lc.first_difference(current, old))
    return lc.coefficient_values(words[H.SBD_MEM_PENDING])


def busy_window(group, name):
    """First and last cycle in which busy can have cleared, from the poll that saw it clear."""
    access = group["cycles"][name]
    return access - POLL, access - 1


# Stop in the hold-off of a verify capture

HOLDOFF_RUNS = {
    "verify_before": dict(chain=1, seed=101, step=H.SBD_STEP_VERIFY_BEFORE,
                          raise_in=H.SBD_STEP_GENERATE),
    "verify_after": dict(chain=3, seed=102, step=H.SBD_STEP_VERIFY_AFTER,
                         raise_in=H.SBD_STEP_COMMIT),
}
# The verify-after case reads SEQ_STATUS and ACT_STATUS in turn after the stop
AFTER_LEAD = 100
AFTER_READS = 40


def holdoff_script(run):
    spec = HOLDOFF_RUNS[run]
    chain = spec["chain"]
    script = prepared_script(chain, spec["seed"])
    script.write(H.SBD_REG_RETRY, HOLDOFF << H.SBD_RETRY_HOLDOFF_SHIFT | TRIES)
    script.write(H.SBD_REG_COMMIT_LEAD, AFTER_LEAD)
    arm(script, chain)
    start(script)

    # The power floor rises once the main capture is kept, so the verify capture is discarded
    tag = "stop"
    wait_step(script, tag, spec["raise_in"], "raise")
    script.write(H.SBD_REG_LOW_POWER, MAX32)
    script.wait(H.SBD_REG_DISCARD_LOWPWR, MAX32, 0, lc.ITER_TIMEOUT, not_equal=True,
                label=(tag, "discarded"))
    if spec["step"] == H.SBD_STEP_VERIFY_BEFORE:
        li.stop_at_once(script, tag)
    else:
        script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_STOP)
        for index in range(AFTER_READS):
            script.read(H.SBD_REG_SEQ_STATUS, label=(tag, f"seq{index}"))
            script.read(chain_reg(chain, "ACT_STATUS"), label=(tag, f"act{index}"))
    wait_idle(script, tag)
    script.write(H.SBD_REG_LOW_POWER, H.SBD_RST_LOW_POWER)
    script.write(H.SBD_REG_RETRY, H.SBD_RST_RETRY)
    final_reads(script, tag, chain)
    return script


def check_holdoff(run):
    spec = HOLDOFF_RUNS[run]
    chain = spec["chain"]
    old = lc.coefficients(lc.RESET_TAPS, spec["seed"])

    def analyse(groups, check, windows, folder):
        group = groups["stop"]
        regs = group["regs"]
        print(f"  first discard seen in cycle {group['cycles']['discarded']}")
        if spec["step"] == H.SBD_STEP_VERIFY_BEFORE:
            li.check_stop_at_once(check, "stop", regs, spec["step"], "verify_before")
            pending = check_outcome(check, "stop", regs, group["words"], old, 0,
                                    discards={"lowpwr": 1})
        else:
            check_pending_in(check, "stop", regs["seq0"], spec["step"])
            seq = [(1 + 4 * index, regs[f"seq{index}"]) for index in range(AFTER_READS)]
            act = [(3 + 4 * index, regs[f"act{index}"]) for index in range(AFTER_READS)]

            # The rollback is taken at once, so its swap back is pending by C + 7
            check("stop/swap_back_requested", act[1][1] & PENDING,
                  f"ACT_STATUS C + 3: {act[0][1]:x}, C + 7: {act[1][1]:x}")
            restored = [setup for setup, value in act if value & BANK == PREPARED & BANK]
            idle = [setup for setup, value in seq if not value & BUSY]
            steps = sorted({value & STEP for _, value in seq if value & BUSY})
            print(f"  after the stop at C: steps {steps} while busy, old bank back from "
                  f"C + {restored[0] if restored else '-'}, busy clear from "
                  f"C + {idle[0] if idle else '-'} (reads 4 cycles apart, "
                  f"COMMIT_LEAD {AFTER_LEAD})")
            pending = check_outcome(check, "stop", regs, group["words"], old, H.SBD_IRQ_ROLLBACK,
                                    discards={"lowpwr": 1})
        check("stop/solved", not np.array_equal(pending, old))
        lcon.check_dac(check, "final", windows.get("final"), chain, old, pending)
    return analyse


# Stop in the last try of a verify capture, which is then discarded

LAST_CHAIN = 3
LAST_SEED = 112
LAST_INTO = 200
# Part: (step of the try, step in which the power floor rises, bits the stop and the skip raise)
LAST_PARTS = {
    "before": (H.SBD_STEP_VERIFY_BEFORE, H.SBD_STEP_GENERATE,
               H.SBD_IRQ_ROLLBACK | H.SBD_IRQ_SKIPPED),
    "after": (H.SBD_STEP_VERIFY_AFTER, H.SBD_STEP_COMMIT, H.SBD_IRQ_ROLLBACK | H.SBD_IRQ_SKIPPED),
}


def last_try_script():
    chain = LAST_CHAIN
    script = prepared_script(chain, LAST_SEED)
    script.write(H.SBD_REG_RETRY, HOLDOFF << H.SBD_RETRY_HOLDOFF_SHIFT | 1)
    for tag, (step, raise_in, _) in LAST_PARTS.items():
        script.write(H.SBD_REG_LOW_POWER, H.SBD_RST_LOW_POWER)
        arm(script, chain)
        start(script)
        wait_step(script, tag, raise_in, "raise")
        script.write(H.SBD_REG_LOW_POWER, MAX32)
        wait_step(script, tag, step, "try")
        script.at(script.cycle + LAST_INTO)
        script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_STOP)
        script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "stop0"))
        script.read(H.SBD_REG_DISCARD_LOWPWR, label=(tag, "running"))
        wait_idle(script, tag)
        closing_reads(script, tag, chain)
        coefficient_reads(script, tag, chain)
    script.write(H.SBD_REG_LOW_POWER, H.SBD_RST_LOW_POWER)
    lcon.settle_and_dump(script, "final", chain)
    return script


def check_last_try(script):
    old = lc.coefficients(lc.RESET_TAPS, LAST_SEED)

    def analyse(groups, check, windows, folder):
        for tag, (step, _, bits) in LAST_PARTS.items():
            group = groups[tag]
            regs = group["regs"]
            check_pending_in(check, tag, regs["stop0"], step)
            check(f"{tag}/try_running", regs["running"] == 0,
                  f"DISCARD_LOWPWR {regs['running']} while the stop is pending")
            # The stop's own row of the outcome table, plus SKIPPED of the failed capture
            pending = check_outcome(check, tag, regs, group["words"], old, bits,
                                    discards={"lowpwr": 1}, skipped=1 << LAST_CHAIN)
        lcon.check_dac(check, "final", windows.get("final"), LAST_CHAIN, old, pending)
    return analyse


# Stop in verify before whose alignment then fails on a receiver that gives DC alone

ALIGN_CHAIN = 0
ALIGN_SEED = 113
# From the middle of correlate on, after the main capture
ALIGN_DC_FROM = 40_000
DC_PLUSARGS = ["+orx_dc_i=100", "+orx_dc_q=-60", "+orx_burst_db=-300",
               "+orx_burst_cycles=100000000"]


def align_fail_script():
    chain = ALIGN_CHAIN
    script = prepared_script(chain, ALIGN_SEED)
    arm(script, chain)
    tag = "run"
    begin = (script.cycle + 4096) & ~15
    lc.align_to_beat(script, begin, (tag, "aligned"))
    start(script)
    script.plusargs = DC_PLUSARGS + [f"+orx_burst_start={begin + ALIGN_DC_FROM}"]
    script.dc_from = begin + ALIGN_DC_FROM
    wait_step(script, tag, H.SBD_STEP_CORRELATE, "correlate")
    script.read(H.SBD_REG_BEAT_COUNT, label=(tag, "correlate_beat"))
    wait_step(script, tag, H.SBD_STEP_VERIFY_BEFORE, "verify")
    script.at(script.cycle + LAST_INTO)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_STOP)
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "stop0"))
    wait_idle(script, tag)
    final_reads(script, tag, chain)
    return script


def check_align_fail(script):
    old = lc.coefficients(lc.RESET_TAPS, ALIGN_SEED)

    def analyse(groups, check, windows, folder):
        group = groups["run"]
        regs = group["regs"]
        check("run/dc_window", regs["correlate_beat"] < script.dc_from,
              f"correlate at beat {regs['correlate_beat']}, DC alone from {script.dc_from}")
        check_pending_in(check, "run", regs["stop0"], H.SBD_STEP_VERIFY_BEFORE)
        # The failed verify alignment keeps its ROLLBACK, the stop withholds ITER_DONE
        pending = check_outcome(check, "run", regs, group["words"], old, H.SBD_IRQ_ROLLBACK)
        lcon.check_dac(check, "final", windows.get("final"), ALIGN_CHAIN, old, pending)
    return analyse


# Software commit held in the quiet wait before the main capture, then a stop

HELD_CHAIN = 2
HELD_SEEDS = (103, 104)
HELD_SWAP_AFTER = 8192
HELD_AHEAD = 20_000
HELD_LANE = 1
# The held COMMIT and the stop follow the swap of the first commit at P in
# cycles P + 8 and P + 12, inside the 16 quiet cycles that follow it
HELD_COMMIT_AT = 8
HELD_STOP_AT = 12
HELD_DUMP = 128
LATE_READS = 6


def held_coefficients():
    old = lc.coefficients(lc.RESET_TAPS, HELD_SEEDS[0])
    new = lc.coefficients(lc.RESET_TAPS, HELD_SEEDS[1])
    new[1] = 1500 - 400j
    return old, new


def held_part(script, tag, chain, late, offset=0):
    """Commit A swaps at P while the capture waits, B is written after it, then the stop.

    offset maps the script cycle to the bench cycle here, and the last one is returned."""
    status = chain_reg(chain, "ACT_STATUS")
    arm(script, chain)
    begin = (script.cycle + offset + 4096) & ~15
    offset = lc.align_to_beat(script, begin, (tag, "aligned"))
    go = begin + 16
    point = go + HELD_SWAP_AFTER
    script.write(chain_reg(chain, "COMMIT_BEAT"), point)
    script.write(chain_reg(chain, "COMMIT"), 0)
    start(script)
    script.read(status, label=(tag, "first_pending"))
    script.write(chain_reg(chain, "COMMIT_BEAT"), point if late else point + HELD_AHEAD)

    script.at(point - 64 - offset)
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "waiting"))
    script.at(point + HELD_COMMIT_AT - offset)
    script.write(chain_reg(chain, "COMMIT"), HELD_LANE)
    script.read(status, label=(tag, "held"))
    stop_cycle = point + HELD_STOP_AT
    script.at(stop_cycle - offset)
    if late:
        script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_STOP)
        # The dump goes one cycle ahead of the next access
        script.cmds.append(("DUMP", script.cycle - 1, HELD_DUMP, 1 << chain))
        script.dump_tags.append(tag)
        for index in range(LATE_READS):
            script.read(H.SBD_REG_IRQ_STATUS, label=(tag, f"irq{index}"))
    else:
        li.stop_at_once(script, tag)
    wait_idle(script, tag, lc.IDLE_TIMEOUT)
    script.read(status, label=(tag, "after_stop"))
    closing_reads(script, tag, chain)
    script.points[tag] = dict(point=point, stop=stop_cycle, second=point + HELD_AHEAD)
    if late:
        script.wait(status, PENDING, 0, 4 * HELD_DUMP, label=(tag, "swapped"))
        # Past the end of the dump window
        script.at(script.cycle + HELD_DUMP)
        script.read(status, label=(tag, "end"))
        return offset

    # Setup phases in Q, Q + 2 and Q + 4 around the point Q of B, with the DAC dump
    second = point + HELD_AHEAD
    offset = lc.align_to_beat(script, second - 64, (tag, "near"), 2 * HELD_AHEAD)
    script.at(second + 1 - offset)
    script.cmds.append(("DUMP", script.cycle - 1, HELD_DUMP, 1 << chain))
    script.dump_tags.append(tag)
    for name in ("at_point", "after_bank", "after_pending"):
        script.read(status, label=(tag, name))
    script.read(H.SBD_REG_IRQ_STATUS, label=(tag, "swap_irq"))
    return offset


def held_script():
    chain = HELD_CHAIN
    script = loop.Script()
    script.points = {}
    lr.configure(script)
    old, new = held_coefficients()
    lr.prepare_chain(script, chain, old)
    loop.load_tables(script, chain, *lc.chain_tables(new, lc.RESET_TAPS, 0))
    script.read(chain_reg(chain, "ACT_STATUS"), label=("ahead", "before"))
    offset = held_part(script, "ahead", chain, late=False)
    held_part(script, "late", chain, late=True, offset=offset)
    return script


def bank_switch(check, tag, window, chain, first, then):
    """Sample index in the window where the DAC leaves the tables of first for those of then."""
    if window is None or not window["complete"]:
        check(f"{tag}/dump", False, "dump window missing")
        return None
    valid, dac, _ = window["chains"][chain]
    got = dac.reshape(-1, 2)
    before = lcon.model_dac(chain, first)
    after = lcon.model_dac(chain, then)
    index = (window["start"] + np.arange(len(dac)) - sm.DP_LAT) % loop.PERIOD
    is_first = np.all(got == before[index].reshape(-1, 2), axis=1)
    is_then = np.all(got == after[index].reshape(-1, 2), axis=1)
    switch = int(np.argmin(is_first)) if not is_first.all() else len(got)
    clean = valid.all() and is_first[:switch].all() and is_then[switch:].all()
    differ = int(np.any(before[index] != after[index], axis=2).sum())
    check(f"{tag}/one_switch", clean and switch < len(got),
          f"first sample off the first tables {switch} of {len(got)}, "
          f"{int((~is_then[switch:]).sum())} later samples off the second")
    check(f"{tag}/tables_differ", differ >= len(got) * 9 // 10, f"{differ} of {len(got)} samples")
    return window["start"] - NAME_TO_DAC + switch // 3, switch % 3


def check_held(script):
    old, new = held_coefficients()

    def analyse(groups, check, windows, folder):
        before = groups["ahead"]["regs"]["before"]
        check("ahead/banks_loaded", before & 0xF == PREPARED, f"ACT_STATUS {before:x}")
        for tag in ("ahead", "late"):
            regs = groups[tag]["regs"]
            check(f"{tag}/first_pending", regs["first_pending"] & PENDING,
                  f"ACT_STATUS {regs['first_pending']:x}")
            waiting = regs["waiting"]
            check(f"{tag}/waiting_in_capture", waiting & (BUSY | STEP) == BUSY | H.SBD_STEP_CAPTURE,
                  status_text(waiting))

            # A swapped to the new tables at P, B is held and counts as pending
            held = regs["held"]
            check(f"{tag}/held_pending", held & (PENDING | BANK) == PENDING,
                  f"ACT_STATUS {held:x} after B, bank 0 active and B pending")
            bits = regs["irq"] & li.ENGINE
            check(f"{tag}/no_event", bits == 0, li.names(bits))
            li.check_discards(check, tag, regs, {})
            li.check_idle(check, tag, regs)
            check(f"{tag}/iter_cycles", regs["iter_cycles"] == 0,
                  f"ITER_CYCLES {regs['iter_cycles']}")

        # B taken after the wait, with its own point
        regs = groups["ahead"]["regs"]
        points = script.points["ahead"]
        li.check_stop_at_once(check, "ahead", regs, H.SBD_STEP_CAPTURE, "capture")
        act = regs["after_stop"]
        check("ahead/still_pending", act & (PENDING | BANK) == PENDING,
              f"ACT_STATUS {act:x} after the stop")
        want = {"at_point": PENDING | LOADED, "after_bank": PENDING | LOADED | BANK,
                "after_pending": LOADED | BANK}
        for name, value in want.items():
            check(f"ahead/{name}", regs[name] & 0xF == value,
                  f"ACT_STATUS {regs[name]:x}, want {value:x}")
        late_bit = H.SBD_IRQ_LATE_COMMIT(HELD_CHAIN)
        check("ahead/not_late", not regs["swap_irq"] & late_bit,
              f"IRQ_STATUS {regs['swap_irq']:08x}")
        switch = bank_switch(check, "ahead", windows.get("ahead"), HELD_CHAIN, new, old)
        if switch is not None:
            check("ahead/switch_at_point", switch == (points["second"], HELD_LANE),
                  f"switch at name {switch[0]} lane {switch[1]}, point {points['second']} "
                  f"lane {HELD_LANE}")

        # B late: taken as a COMMIT written in the first cycle A after the wait,
        # so it swaps at (A + 1, 0) and raises LATE_COMMIT from A + 3
        regs = groups["late"]["regs"]
        points = script.points["late"]
        stop = points["stop"]
        switch = bank_switch(check, "late", windows.get("late"), HELD_CHAIN, new, old)
        if switch is None:
            return
        first_after = switch[0] - 1
        print(f"  late: stop written at {stop}, swap at name {switch[0]} lane {switch[1]}, "
              f"so taken in cycle C + {first_after - stop}")
        check("late/lane_zero", switch[1] == 0, f"lane {switch[1]}")
        check("late/taken_after_wait", stop + 1 <= first_after <= stop + li.STOP_BOUND,
              f"taken in cycle C + {first_after - stop}, the wait ends by C + {li.STOP_BOUND}")
        setups = [stop + 1 + 2 * index for index in range(LATE_READS)]
        flags = [bool(regs[f"irq{index}"] & late_bit) for index in range(LATE_READS)]
        shown = ", ".join(f"C + {setup - stop}: {regs[f'irq{index}']:08x}"
                          for index, setup in enumerate(setups))
        due = first_after + 3
        want = [setup >= due for setup in setups]
        check("late/late_commit", flags == want,
              f"IRQ_STATUS {shown}, LATE_COMMIT due from C + {due - stop}")
    return analyse


# Late software commit written around the stop that ends the quiet wait

# Cycles of the COMMIT write from the stop at C
HELD_EDGE_WRITES = (-4, -3, -2, 2, 3, 4, 5)


def held_edge_script(delta):
    chain = HELD_CHAIN
    script = loop.Script()
    lr.configure(script)
    old, new = held_coefficients()
    lr.prepare_chain(script, chain, old)
    loop.load_tables(script, chain, *lc.chain_tables(new, lc.RESET_TAPS, 0))
    arm(script, chain)
    tag = "run"
    begin = (script.cycle + 4096) & ~15
    offset = lc.align_to_beat(script, begin, (tag, "aligned"))
    point = begin + 16 + HELD_SWAP_AFTER
    script.write(chain_reg(chain, "COMMIT_BEAT"), point)
    script.write(chain_reg(chain, "COMMIT"), 0)
    start(script)
    script.write(chain_reg(chain, "COMMIT_BEAT"), point)
    stop = point + HELD_STOP_AT
    script.stop, script.commit = stop, stop + delta
    if delta < 0:
        script.at(script.commit - offset)
        script.write_any(chain_reg(chain, "COMMIT"), HELD_LANE, "commit")
    script.at(stop - offset)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_STOP)
    script.cmds.append(("DUMP", script.cycle - 1, HELD_DUMP, 1 << chain))
    script.dump_tags.append(tag)
    if delta > 0:
        script.at(script.commit - offset)
        script.write_any(chain_reg(chain, "COMMIT"), HELD_LANE, "commit")
    wait_idle(script, tag, lc.IDLE_TIMEOUT)
    closing_reads(script, tag, chain)
    script.at(stop + HELD_DUMP + 16 - offset)
    script.read(chain_reg(chain, "ACT_STATUS"), label=(tag, "end"))
    return script


def held_edge_case(binary):
    old, new = held_coefficients()
    failures = []
    for delta in HELD_EDGE_WRITES:
        tag = f"W{delta:+d}"
        script = held_edge_script(delta)

        def analyse(groups, check, folder, tag=tag, script=script):
            regs = groups["run"]["regs"]
            answers = loop.read_answers(folder, script) or {}
            check(f"{tag}/commit_accepted", answers.get("commit") == 0,
                  f"pslverr {answers.get('commit')}")
            windows = dict(zip(script.dump_tags, loop.read_dumps(folder)))
            switch = bank_switch(check, tag, windows.get("run"), HELD_CHAIN, new, old)
            late = regs["irq"] & H.SBD_IRQ_LATE_COMMIT(HELD_CHAIN)
            check(f"{tag}/late_commit", late, f"IRQ_STATUS {regs['irq']:08x}")
            bits = regs["irq"] & li.ENGINE
            check(f"{tag}/no_event", bits == 0, li.names(bits))
            if switch is None:
                return
            # Held until the first cycle A after the wait, or taken as written
            stop, written = script.stop, script.commit
            taken = switch[0] - 1
            held = written < stop and stop + 1 <= taken <= stop + li.STOP_BOUND
            print(f"  {tag}: COMMIT at C {delta:+d}, swap at name {switch[0]} lane {switch[1]}, "
                  f"taken in C + {taken - stop}")
            check(f"{tag}/taken_once", switch[1] == 0 and (held or taken == written),
                  f"taken in C + {taken - stop}, written in C {delta:+d}")

        failed = lc.run_script(binary, f"stop_held_commit_edge_{tag}", script, analyse)
        failures += [f"{tag}:{failure}" for failure in failed]
    return failures


# Stop in the settle of select and of commit, and in a running capture try

SELECT_CHAIN = 3
SELECT_SEED = 105
SELECT_SETTLE = 6000
SELECT_STOP_AFTER = 200
SELECT_STILL = 3000
# Cycles allowed after a step ends for the stop to clear busy
END_SLACK = 8


def z_sample_reads(script, tag, chain):
    lc.read_memory(script, chain, H.SBD_MEM_Z, SAMPLE_WORDS, tag)


def select_script():
    chain = SELECT_CHAIN
    script = prepared_script(chain, SELECT_SEED)
    script.write(H.SBD_REG_SETTLE, SELECT_SETTLE)
    z_sample_reads(script, "before", chain)
    arm(script, chain)
    tag = "stop"
    offset = lc.align_to_beat(script, (script.cycle + 4096) & ~15, (tag, "aligned"))
    script.points = {"start": script.cycle + offset}
    start(script)
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "started"))
    script.at(script.points["start"] + SELECT_STOP_AFTER - offset)
    script.points["stop"] = script.cycle + offset
    li.stop_at_once(script, tag)
    script.at(script.points["stop"] + SELECT_STILL - offset)
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "still"))
    wait_idle(script, tag)
    closing_reads(script, tag, chain)
    coefficient_reads(script, tag, chain)
    z_sample_reads(script, "after", chain)
    return script


def check_select(script):
    old = lc.coefficients(lc.RESET_TAPS, SELECT_SEED)

    def analyse(groups, check, windows, folder):
        group = groups["stop"]
        regs = group["regs"]
        points = script.points
        check_pending_in(check, "stop", regs["stop0"], H.SBD_STEP_SELECT)
        check_pending_in(check, "stop/still", regs["still"], H.SBD_STEP_SELECT)
        first, last = busy_window(group, "idle")
        print(f"  start written at {points['start']}, stop at {points['stop']}, "
              f"busy clear between {first} and {last} ({first - points['start']} to "
              f"{last - points['start']} after the start)")
        check("stop/waits_for_settle", last >= points["start"] + SELECT_SETTLE
              and first <= points["start"] + SELECT_SETTLE + 2 + li.STOP_BOUND + END_SLACK,
              f"busy clear between start + {first - points['start']} and "
              f"start + {last - points['start']}, SETTLE {SELECT_SETTLE}")
        check_outcome(check, "stop", regs, group["words"], old, 0, act=PREPARED)
        before = groups["before"]["words"][H.SBD_MEM_Z]
        after = groups["after"]["words"][H.SBD_MEM_Z]
        check("stop/no_capture", before == after, "" if before == after else "z buffer written")

        # m_obs_sel takes the chain in the second cycle of select
        with open(os.path.join(folder, "obs_sel.txt")) as handle:
            changes = [tuple(int(field) for field in line.split()) for line in handle]
        moved = [cycle for cycle, sel in changes if sel == SELECT_CHAIN and cycle > points["start"]]
        check("stop/obs_sel", moved and moved[0] <= points["start"] + 3,
              f"m_obs_sel changes {changes[-3:]}")
    return analyse


COMMIT_CHAIN = 0
COMMIT_SEED = 106
COMMIT_SETTLE = 6000
COMMIT_STILL = 3000


def commit_settle_script():
    chain = COMMIT_CHAIN
    script = prepared_script(chain, COMMIT_SEED)
    arm(script, chain)
    start(script)
    tag = "stop"
    wait_step(script, tag, H.SBD_STEP_GENERATE, "generate")
    script.write(H.SBD_REG_SETTLE, COMMIT_SETTLE)
    status = chain_reg(chain, "ACT_STATUS")
    wait_step(script, tag, H.SBD_STEP_COMMIT, "commit")
    script.wait(status, PENDING, PENDING, lc.STEP_TIMEOUT, label=(tag, "swap_requested"))
    script.wait(status, PENDING, 0, lc.STEP_TIMEOUT, label=(tag, "swapped"))
    script.read(status, label=(tag, "act_swapped"))
    li.stop_at_once(script, tag)
    script.at(script.cycle + COMMIT_STILL)
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "still"))
    wait_idle(script, tag)
    script.write(H.SBD_REG_SETTLE, H.SBD_RST_SETTLE)
    final_reads(script, tag, chain)
    return script


def check_commit_settle(script):
    old = lc.coefficients(lc.RESET_TAPS, COMMIT_SEED)

    def analyse(groups, check, windows, folder):
        group = groups["stop"]
        regs, cycles = group["regs"], group["cycles"]
        check("stop/swapped", regs["act_swapped"] & (BANK | PENDING) == 0,
              f"ACT_STATUS {regs['act_swapped']:x} before the stop")
        check_pending_in(check, "stop", regs["stop0"], H.SBD_STEP_COMMIT)
        check_pending_in(check, "stop/still", regs["still"], H.SBD_STEP_COMMIT)

        # The pending flag clears from n + 4, n being the swap, and the settle follows the swap
        swap_earliest = cycles["swapped"] - 1 - 16 - 4
        first, last = busy_window(group, "idle")
        print(f"  swap at {swap_earliest} or up to 15 cycles later, busy clear between "
              f"{first} and {last}, SETTLE {COMMIT_SETTLE}")
        check("stop/waits_for_settle", last >= swap_earliest + COMMIT_SETTLE,
              f"busy clear by {last}, settle ends no earlier than {swap_earliest + COMMIT_SETTLE}")
        pending = check_outcome(check, "stop", regs, group["words"], old, H.SBD_IRQ_ROLLBACK)
        check("stop/solved", not np.array_equal(pending, old))
        lcon.check_dac(check, "final", windows.get("final"), COMMIT_CHAIN, old, pending)
    return analyse


TRY_CHAIN = 1
TRY_SEED = 107
TRY_INTO = 200
TRY_STILL = 1000
# Run: (tries, power floor raised)
TRY_RUNS = {
    "kept": (TRIES, False),
    "last": (1, True),
    "first": (TRIES, True),
}


def capture_try_script():
    chain = TRY_CHAIN
    script = prepared_script(chain, TRY_SEED)
    for tag, (tries, floor) in TRY_RUNS.items():
        script.write(H.SBD_REG_RETRY, HOLDOFF << H.SBD_RETRY_HOLDOFF_SHIFT | tries)
        script.write(H.SBD_REG_LOW_POWER, MAX32 if floor else H.SBD_RST_LOW_POWER)
        arm(script, chain)
        start(script)
        wait_step(script, tag, H.SBD_STEP_CAPTURE, "capture")
        script.at(script.cycle + TRY_INTO)
        script.read(H.SBD_REG_BEAT_COUNT, label=(tag, "stop_beat"))
        li.stop_at_once(script, tag)
        script.at(script.cycle + TRY_STILL)
        script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "still"))
        wait_idle(script, tag)
        closing_reads(script, tag, chain)
        coefficient_reads(script, tag, chain)
        if tag == "kept":
            lc.read_memory(script, chain, H.SBD_MEM_Z, 3 * lc.CAPTURE_BEATS, tag)
    script.write(H.SBD_REG_LOW_POWER, H.SBD_RST_LOW_POWER)
    script.write(H.SBD_REG_RETRY, H.SBD_RST_RETRY)
    return script


def check_capture_try(script):
    old = lc.coefficients(lc.RESET_TAPS, TRY_SEED)

    def analyse(groups, check, windows, folder):
        for tag, (tries, floor) in TRY_RUNS.items():
            group = groups[tag]
            regs = group["regs"]
            check_pending_in(check, tag, regs["stop0"], H.SBD_STEP_CAPTURE)
            check_pending_in(check, f"{tag}/still", regs["still"], H.SBD_STEP_CAPTURE)
            # BEAT_COUNT is taken in the setup phase, three cycles before the stop
            stop = regs["stop_beat"] + 3
            first, last = busy_window(group, "idle")
            print(f"  {tag}: stop at {stop}, busy clear between C + {first - stop} and "
                  f"C + {last - stop}")
            # The try ends at most a whole capture after the stop, and no hold-off follows it
            check(f"{tag}/ends_with_try", first <= stop + lc.CAPTURE_BEATS + END_SLACK,
                  f"busy clear from C + {first - stop}")
            skipped = tries == 1 and floor
            bits = H.SBD_IRQ_SKIPPED if skipped else 0
            check_outcome(check, tag, regs, group["words"], old, bits, act=PREPARED,
                          discards={"lowpwr": 1} if floor else {},
                          skipped=1 << TRY_CHAIN if skipped else 0)

        # The running try was completed: the buffer holds 2,731 consecutive DAC beats
        model = lcon.model_dac(TRY_CHAIN, old)
        captured = lc.capture_beats(groups["kept"]["words"][H.SBD_MEM_Z])
        runs = lc.find_run(model, captured)
        matched = max((run[1] for run in runs), default=0)
        check("kept/whole_capture", matched == lc.CAPTURE_BEATS,
              f"{matched} of {lc.CAPTURE_BEATS} beats match the model DAC output")
    return analyse


# Stop written at the cycles around a step boundary

EDGE_CHAIN = 0
EDGE_SEED = 108
EDGE_SETTLE = 64
# Boundary: (old step, new step). After decide the step field reads 0.
EDGES = {
    "commit": (H.SBD_STEP_VERIFY_BEFORE, H.SBD_STEP_COMMIT),
    "decide": (H.SBD_STEP_VERIFY_AFTER, H.SBD_STEP_DECIDE),
    "end": (H.SBD_STEP_DECIDE, H.SBD_STEP_IDLE),
    "next": (H.SBD_STEP_DECIDE, H.SBD_STEP_SELECT),
}
# In continuous mode over chains 0 and 1 the next chain follows the closing cycle,
# so a stop there must end the engine within the select of that chain
NEXT_MASK = 0b0011
NEXT_TIMEOUT = 2000
FINE_READS = 10
# Outcome of a stop taken by a step: (engine bits, ITER_CYCLES updated)
STOP_OUTCOMES = {
    H.SBD_STEP_VERIFY_BEFORE: (0, False),
    H.SBD_STEP_COMMIT: (H.SBD_IRQ_ROLLBACK, False),
    H.SBD_STEP_VERIFY_AFTER: (H.SBD_IRQ_ROLLBACK, False),
    H.SBD_STEP_DECIDE: (H.SBD_IRQ_ROLLBACK | H.SBD_IRQ_ITER_DONE, True),
}


def edge_script(edge, mode, value=None):
    """One iteration from an exact start. mode is coarse, fine (value: the coarse poll) or
    stop (value: the stop cycle)."""
    old_step, new_step = EDGES[edge]
    chain = EDGE_CHAIN
    script = prepared_script(chain, EDGE_SEED)
    script.write(H.SBD_REG_SETTLE, EDGE_SETTLE)
    arm(script, chain)
    idle_timeout = lc.ITER_TIMEOUT
    if edge == "next":
        lr.prepare_chain(script, 1, lc.coefficients(lc.RESET_TAPS, EDGE_SEED))
        script.write(H.SBD_REG_IRQ_STATUS, MAX32)
        script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_CONTINUOUS
                     | NEXT_MASK << H.SBD_SEQ_CTRL_MASK_SHIFT)
        idle_timeout = NEXT_TIMEOUT
    tag = "run"
    offset = lc.align_to_beat(script, (script.cycle + 4096) & ~15, (tag, "aligned"))
    script.go = script.cycle + offset
    start(script)

    # No wait from the start to the reads or the stop, so their cycles are exact
    if mode == "coarse":
        wait_step(script, tag, old_step, "old")
        wait_step(script, tag, new_step, "new")
        if edge == "next":
            script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_STOP)
    elif mode == "fine":
        script.at(value - 2 * FINE_READS + 2 - offset)
        for index in range(FINE_READS):
            script.read(H.SBD_REG_SEQ_STATUS, label=(tag, f"fine{index}"))
        script.fine_setups = [value - 2 * FINE_READS + 1 + 2 * index for index in range(FINE_READS)]
        if edge == "next":
            script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_STOP)
    else:
        script.at(value - offset)
        script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_STOP)
        script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "stop0"))
    wait_idle(script, tag, idle_timeout)
    closing_reads(script, tag, chain)
    coefficient_reads(script, tag, chain)
    if edge == "next":
        script.read(chain_reg(1, "ACT_STATUS"), label=("next", "act_status"))
        coefficient_reads(script, "next", 1)
    if mode == "stop":
        lcon.settle_and_dump(script, "final", chain)
    return script


def edge_run(binary, name, script, analyse):
    found = {}

    def wrapped(groups, check, folder):
        analyse(groups, check, dict(zip(script.dump_tags, loop.read_dumps(folder))), found)

    failed = lc.run_script(binary, name, script, wrapped)
    return found, failed


def edge_case(binary, edge):
    old_step, new_step = EDGES[edge]
    name = f"stop_edge_{edge}"
    old = lc.coefficients(lc.RESET_TAPS, EDGE_SEED)

    # Coarse: the poll that first sees the new step, and the outcome without a stop
    script = edge_script(edge, "coarse")

    def coarse(groups, check, windows, found):
        group = groups["run"]
        seen = group["regs"]["old"]
        check("coarse/old_step", seen & STEP == old_step and (seen & H.SBD_SEQ_STATUS_CHAIN_MASK)
              >> H.SBD_SEQ_STATUS_CHAIN_SHIFT == EDGE_CHAIN, status_text(seen))
        found["poll"] = group["cycles"]["new"]
        found["baseline"] = group
        bits = group["regs"]["irq"] & li.ENGINE
        print(f"  new step {new_step} seen by the poll in cycle {found['poll']}, "
              f"{found['poll'] - script.go} after the start, without a stop {li.names(bits)}")

    coarse_found, failed = edge_run(binary, f"{name}_coarse", script, coarse)
    if failed or "poll" not in coarse_found:
        return ["coarse"] + failed

    # Fine: SEQ_STATUS every other cycle over the 16 cycles before that poll
    script = edge_script(edge, "fine", coarse_found["poll"])

    def fine(groups, check, windows, found):
        regs = groups["run"]["regs"]
        steps = [regs[f"fine{index}"] & STEP for index in range(FINE_READS)]
        setups = script.fine_setups
        olds = [setup for setup, step in zip(setups, steps) if step == old_step]
        news = [setup for setup, step in zip(setups, steps) if step != old_step]
        ok = olds and news and max(olds) < min(news) and min(news) - max(olds) == 2
        check("fine/one_change", ok, f"steps {steps} at setups {setups[0]} to {setups[-1]}")
        if ok:
            found["boundary"] = max(olds) + 1
            print(f"  step {old_step} last seen in {max(olds)}, new in {min(news)}: the new "
                  f"step begins in {max(olds) + 1} or {max(olds) + 2}")

    fine_found, failed = edge_run(binary, f"{name}_fine", script, fine)
    if failed or "boundary" not in fine_found:
        return ["fine"] + failed

    # The stop seen in the cycle before and in the first cycle of the new step, whichever
    # of the two cycles that is
    baseline = coarse_found["baseline"]
    boundary = fine_found["boundary"]
    failures = []
    sides = set()
    last = boundary + 1 if edge == "next" else boundary
    for stop in range(boundary - 2, last + 1):
        script = edge_script(edge, "stop", stop)
        tag = f"C{stop - boundary:+d}"

        def analyse(groups, check, windows, found, tag=tag):
            group = groups["run"]
            regs = group["regs"]
            seen = regs["stop0"]
            step = seen & STEP
            busy = bool(seen & BUSY)
            print(f"  {tag}: stop written at {stop}, {status_text(seen)} at {stop + 1}")
            check(f"{tag}/one_of_two", busy and step in (old_step, new_step)
                  or edge == "end" and not busy
                  or edge == "next" and busy and step == H.SBD_STEP_IDLE, status_text(seen))
            if edge == "next":
                # The next chain is selected at most, so nothing of it changes
                nxt = groups["next"]
                act = nxt["regs"]["act_status"] & 0xF
                check(f"{tag}/next_chain_banks", act == PREPARED, f"ACT_STATUS {act:x}")
                current = lc.coefficient_values(nxt["words"][H.SBD_MEM_COEF])
                check(f"{tag}/next_chain_coefficients", np.array_equal(current, old),
                      lc.first_difference(current, old))
            if busy and step in STOP_OUTCOMES:
                check(f"{tag}/stop_pending", seen & STOP, status_text(seen))
                bits, done = STOP_OUTCOMES[step]
                sides.add(step)
                pending = check_outcome(check, tag, regs, group["words"], old, bits,
                                        iter_done=done)
                lcon.check_dac(check, f"{tag}/final", windows.get("final"), EDGE_CHAIN, old,
                               pending)
                return

            # After decide the stop finds the iteration over and changes nothing
            sides.add(new_step)
            base = baseline["regs"]
            want = base["irq"] & li.ENGINE
            got = regs["irq"] & li.ENGINE
            check(f"{tag}/engine_bits", got == want, f"got {li.names(got)}, want {li.names(want)}")
            check(f"{tag}/same_as_unstopped", (regs["iter_cycles"], regs["act_status"] & 0xF)
                  == (base["iter_cycles"], base["act_status"] & 0xF),
                  f"ITER_CYCLES {regs['iter_cycles']}, ACT_STATUS {regs['act_status']:x}, "
                  f"without a stop {base['iter_cycles']}, {base['act_status']:x}")
            check(f"{tag}/stop_cleared", not regs["status"] & (STOP | BUSY),
                  status_text(regs["status"]))
            current = lc.coefficient_values(group["words"][H.SBD_MEM_COEF])
            want_coef = lc.coefficient_values(baseline["words"][H.SBD_MEM_COEF])
            check(f"{tag}/coefficients", np.array_equal(current, want_coef),
                  lc.first_difference(current, want_coef))
            lcon.check_dac(check, f"{tag}/final", windows.get("final"), EDGE_CHAIN, current)

        _, failed = edge_run(binary, f"{name}_{tag}", script, analyse)
        failures += [f"{tag}:{failure}" for failure in failed]
    if sides != {old_step, new_step}:
        print(f"  FAIL both_sides the stops landed in steps {sorted(sides)} only")
        failures.append("both_sides")
    return failures


# Stop swept cycle by cycle across the start of a main capture try

SWEEP_CHAIN = 1
SWEEP_SEED = 109
SWEEP_HOLDOFF = 256
# Sweep: (tries, discards before the swept try, first and last stop from the reference)
SWEEPS = {
    "quiet": (1, 0, -2, 24),
    "holdoff": (2, 1, SWEEP_HOLDOFF - 4, SWEEP_HOLDOFF + 24),
}


def sweep_script(kind, mode, value=None):
    """Every try below the power floor. The reference is the first cycle of the capture
    step (quiet) or of the hold-off after the first try (holdoff)."""
    tries = SWEEPS[kind][0]
    chain = SWEEP_CHAIN
    script = prepared_script(chain, SWEEP_SEED)
    script.write(H.SBD_REG_SETTLE, EDGE_SETTLE)
    script.write(H.SBD_REG_RETRY, SWEEP_HOLDOFF << H.SBD_RETRY_HOLDOFF_SHIFT | tries)
    script.write(H.SBD_REG_LOW_POWER, MAX32)
    arm(script, chain)
    tag = "run"
    offset = lc.align_to_beat(script, (script.cycle + 4096) & ~15, (tag, "aligned"))
    start(script)
    if kind == "quiet":
        addr, mask, reached = H.SBD_REG_SEQ_STATUS, STEP, H.SBD_STEP_CAPTURE
    else:
        addr, mask, reached = H.SBD_REG_DISCARD_LOWPWR, MAX32, 1
    script.reached = lambda value: value & mask == reached
    if mode == "coarse":
        script.wait(addr, mask, reached, lc.ITER_TIMEOUT, label=(tag, "reference"))
    elif mode == "fine":
        script.at(value - 2 * FINE_READS + 2 - offset)
        for index in range(FINE_READS):
            script.read(addr, label=(tag, f"fine{index}"))
        script.fine_setups = [value - 2 * FINE_READS + 1 + 2 * index for index in range(FINE_READS)]
    else:
        script.at(value - offset)
        li.stop_at_once(script, tag)
    wait_idle(script, tag)
    closing_reads(script, tag, chain)
    return script


def sweep_case(binary, kind):
    _, before, first, last = SWEEPS[kind]
    name = f"stop_sweep_{kind}"
    script = sweep_script(kind, "coarse")

    def coarse(groups, check, windows, found):
        found["poll"] = groups["run"]["cycles"]["reference"]

    coarse_found, failed = edge_run(binary, f"{name}_coarse", script, coarse)
    if failed or "poll" not in coarse_found:
        return ["coarse"] + failed
    script = sweep_script(kind, "fine", coarse_found["poll"])

    def fine(groups, check, windows, found):
        regs = groups["run"]["regs"]
        seen = [script.reached(regs[f"fine{index}"]) for index in range(FINE_READS)]
        setups = script.fine_setups
        ok = any(seen) and not all(seen) and seen == sorted(seen)
        check("fine/one_change", ok, f"{seen} at setups {setups[0]} to {setups[-1]}")
        if ok:
            found["reference"] = setups[seen.index(True)] - 1
            print(f"  reference in {found['reference']} or one cycle later")

    fine_found, failed = edge_run(binary, f"{name}_fine", script, fine)
    if failed or "reference" not in fine_found:
        return ["fine"] + failed

    reference = fine_found["reference"]
    failures, outcomes = [], []
    for delta in range(first, last + 1):
        stop = reference + delta
        tag = f"R{delta:+d}"
        script = sweep_script(kind, "stop", stop)

        def analyse(groups, check, windows, found, tag=tag):
            regs = groups["run"]["regs"]
            lowpwr = regs["lowpwr"]
            bits = regs["irq"] & li.ENGINE
            field = (regs["status"] & H.SBD_SEQ_STATUS_SKIP_MASK) >> H.SBD_SEQ_STATUS_SKIP_SHIFT
            if regs["stop0"] & STEP == H.SBD_STEP_SELECT:
                # Still in select, so taken at the boundary, and the capture wait ends at once
                outcomes.append((delta, "select"))
                check_pending_in(check, tag, regs["stop0"], H.SBD_STEP_SELECT)
                check(f"{tag}/no_try", lowpwr == 0 and bits == 0 and field == 0,
                      f"DISCARD_LOWPWR {lowpwr}, {li.names(bits)}, skip field {field:x}")
            elif lowpwr == before:
                # Taken in the wait: at once, and the try never starts
                outcomes.append((delta, "at_once"))
                li.check_stop_at_once(check, tag, regs, H.SBD_STEP_CAPTURE, "capture")
                check(f"{tag}/no_skip", bits == 0 and field == 0,
                      f"{li.names(bits)}, skip field {field:x}")
            else:
                # Taken in the try: it runs to its end, is discarded and, as the last, skipped
                outcomes.append((delta, "try"))
                check_pending_in(check, tag, regs["stop0"], H.SBD_STEP_CAPTURE)
                check(f"{tag}/one_more_try", lowpwr == before + 1, f"DISCARD_LOWPWR {lowpwr}")
                check(f"{tag}/skipped", bits == H.SBD_IRQ_SKIPPED and field == 1 << SWEEP_CHAIN,
                      f"{li.names(bits)}, skip field {field:x}")
            print(f"  {tag}: stop at {stop}, {outcomes[-1][1]}")

        _, failed = edge_run(binary, f"{name}_{tag}", script, analyse)
        failures += [f"{tag}:{failure}" for failure in failed]
    order = {"select": 0, "at_once": 1, "try": 2}
    kinds = [kind for _, kind in outcomes]
    switch = kinds.index("try") if "try" in kinds else None
    print(f"  first stop that lets the try run: reference "
          f"{outcomes[switch][0] if switch is not None else 'none'}")
    ranks = [order[kind] for kind in kinds]
    if switch is None or "at_once" not in kinds or ranks != sorted(ranks):
        print(f"  FAIL one_switch outcomes {outcomes}")
        failures.append("one_switch")
    return failures


# Stop written in the cycles in which generate's wait for a software commit ends

GEN_CHAIN = 2
GEN_SEEDS = (110, 111)
# Generate begins about 192,100 cycles after the start
GEN_POINT = 196_000
GEN_SWEEP = range(0, 11)


def gen_coefficients():
    old = lc.coefficients(lc.RESET_TAPS, GEN_SEEDS[0])
    other = lc.coefficients(lc.RESET_TAPS, GEN_SEEDS[1])
    other[1] = 1500 - 400j
    return old, other


def gen_script(delta):
    """Old tables in bank 1, other tables in bank 0, a software swap to bank 0 at P
    while generate waits, and a stop at P + delta."""
    chain = GEN_CHAIN
    _, other = gen_coefficients()
    script = prepared_script(chain, GEN_SEEDS[0])
    loop.load_tables(script, chain, *lc.chain_tables(other, lc.RESET_TAPS, 0))
    arm(script, chain)
    tag = "run"
    offset = lc.align_to_beat(script, (script.cycle + 4096) & ~15, (tag, "aligned"))
    point = script.cycle + offset + GEN_POINT & ~15
    start(script)
    wait_step(script, tag, H.SBD_STEP_SOLVE, "solve")
    script.write(chain_reg(chain, "COMMIT_BEAT"), point)
    script.write(chain_reg(chain, "COMMIT"), 0)
    script.read(chain_reg(chain, "ACT_STATUS"), label=(tag, "requested"))
    wait_step(script, tag, H.SBD_STEP_GENERATE, "generate")
    offset = lc.align_to_beat(script, point - 64, (tag, "near"), 2 * GEN_POINT)
    script.stop = point + delta
    script.at(script.stop - offset)
    li.stop_at_once(script, tag)
    wait_idle(script, tag)
    closing_reads(script, tag, chain)
    coefficient_reads(script, tag, chain)

    # The shadow bank is committed only when it is still marked loaded
    script.write(chain_reg(chain, "COMMIT_BEAT"), 0)
    script.write_any(chain_reg(chain, "COMMIT"), 0, "commit")
    lcon.settle_and_dump(script, "final", chain)
    return script


def gen_case(binary):
    old, other = gen_coefficients()
    failures, outcomes = [], []
    for delta in GEN_SWEEP:
        tag = f"P{delta:+d}"
        script = gen_script(delta)

        def analyse(groups, check, windows, found, tag=tag, script=script):
            group = groups["run"]
            regs = group["regs"]
            check(f"{tag}/requested", regs["requested"] & PENDING,
                  f"ACT_STATUS {regs['requested']:x}")
            check_pending_in(check, tag, regs["stop0"], H.SBD_STEP_GENERATE)
            at_once = not regs["stop1"] & BUSY
            outcomes.append((delta, "at_once" if at_once else "generated"))
            if at_once:
                li.check_stop_at_once(check, tag, regs, H.SBD_STEP_GENERATE, "generate")
            # Bank 0 active after the software swap, bank 1 loaded unless generate wrote it
            want = LOADED if at_once else H.SBD_ACT_STATUS_LOADED0
            check_outcome(check, tag, regs, group["words"], old, 0, act=want)
            answers = script.answers or {}
            committed = answers.get("commit") == 0
            check(f"{tag}/commit_answer", "commit" in answers and committed == at_once,
                  f"pslverr {answers.get('commit')}, shadow bank "
                  f"{'loaded' if at_once else 'dropped'}")
            if committed:
                lcon.check_dac(check, f"{tag}/final", windows.get("final"), GEN_CHAIN, old, other)
            else:
                lcon.check_dac(check, f"{tag}/final", windows.get("final"), GEN_CHAIN, other, old)
            print(f"  {tag}: stop at {script.stop}, {outcomes[-1][1]}")

        def wrapped(groups, check, folder, script=script, analyse=analyse):
            script.answers = loop.read_answers(folder, script)
            analyse(groups, check, dict(zip(script.dump_tags, loop.read_dumps(folder))), {})

        failed = lc.run_script(binary, f"stop_generate_wait_{tag}", script, wrapped)
        failures += [f"{tag}:{failure}" for failure in failed]
    kinds = [kind for _, kind in outcomes]
    print(f"  outcomes {outcomes}")
    if "generated" not in kinds or "at_once" not in kinds or kinds != sorted(
            kinds, key=lambda kind: kind != "at_once"):
        print("  FAIL one_switch")
        failures.append("one_switch")
    return failures


CASES = {
    "stop_holdoff_verify_before": (lambda: holdoff_script("verify_before"),
                                   lambda script: check_holdoff("verify_before")),
    "stop_holdoff_verify_after": (lambda: holdoff_script("verify_after"),
                                  lambda script: check_holdoff("verify_after")),
    "stop_quiet_held_commit": (held_script, check_held),
    "stop_verify_last_try": (last_try_script, check_last_try),
    "stop_verify_align_fail": (align_fail_script, check_align_fail),
    "stop_select_settle": (select_script, check_select),
    "stop_commit_settle": (commit_settle_script, check_commit_settle),
    "stop_capture_try": (capture_try_script, check_capture_try),
}


EDGE_CASES = {f"stop_edge_{edge}": edge for edge in EDGES}
SWEEP_CASES = {f"stop_sweep_{kind}": kind for kind in SWEEPS}


def run_case(binary, name):
    if name in EDGE_CASES:
        return edge_case(binary, EDGE_CASES[name])
    if name in SWEEP_CASES:
        return sweep_case(binary, SWEEP_CASES[name])
    if name == "stop_generate_wait":
        return gen_case(binary)
    if name == "stop_held_commit_edge":
        return held_edge_case(binary)
    make_script, make_checker = CASES[name]
    script = make_script()
    checker = make_checker(script)

    def analyse(groups, check, folder):
        checker(groups, check, dict(zip(script.dump_tags, loop.read_dumps(folder))), folder)

    plusargs = lc.QUIET_RECEIVER + getattr(script, "plusargs", [])
    return lc.run_script(binary, name, script, analyse, plusargs=plusargs)


if __name__ == "__main__":
    sys.exit(lc.main(__doc__, {**CASES, **EDGE_CASES, **SWEEP_CASES, "stop_generate_wait": None,
                                 "stop_held_commit_edge": None},
                     run_case))
