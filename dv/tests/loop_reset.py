#!/usr/bin/env python3
"""Closed-loop reset in every sequencer step, then an access and a beat in the first cycle after it."""
import sys

import numpy as np

import loop
import loop_cases as lc
import loop_irq as li
import sbd_adapt_model as am
from cases_header import load_header

sm = loop.sm
H = load_header()
MAX32 = 0xFFFFFFFF

RESET_LENGTH = 3
# Pending coefficients and solver solution, with their lengths in words
SOLVER_MEMORIES = (("pending", lc.MEM_PENDING, 48), ("solution", lc.MEM_SOLUTION, 96))
# Starts after the reset reads, long enough to see the first beats after the reset come out
DUMP_LENGTH = 320
STEP_NAMES = {H.SBD_STEP_SELECT: "select", H.SBD_STEP_CAPTURE: "capture",
              H.SBD_STEP_ALIGN: "align", H.SBD_STEP_CORRELATE: "correlate",
              H.SBD_STEP_SOLVE: "solve", H.SBD_STEP_GENERATE: "generate",
              H.SBD_STEP_VERIFY_BEFORE: "verify_before", H.SBD_STEP_COMMIT: "commit",
              H.SBD_STEP_VERIFY_AFTER: "verify_after", H.SBD_STEP_DECIDE: "decide",
              H.SBD_STEP_INIT: "initialise"}


def configure(script):
    lc.configure(script)
    script.write(H.SBD_REG_REFINE, 0)


def reset_reads(script, tag, chain):
    """Reset values as given in the register tables, compared by the bench as they are read."""
    script.read(H.SBD_REG_SEQ_STATUS, MAX32, 0, label=(tag, "after_reset"))
    # The dump runs beside the reads below and goes one cycle ahead of the next access
    script.cmds.append(("DUMP", script.cycle - 1, DUMP_LENGTH, 0xF))
    expected = [(H.SBD_REG_IRQ_STATUS, 0), (H.SBD_REG_IRQ_ENABLE, 0), (H.SBD_REG_SEQ_CTRL, 0),
                (H.SBD_REG_MEM_ADDR, 0), (H.SBD_REG_BEAT_COUNT, None)]
    for name in ("SETTLE", "RETRY", "CLIP_MAX", "LOW_POWER", "ALIGN_RATIO", "LOADING", "MU",
                 "REFINE", "REFINE_THRESHOLD", "VERIFY_MARGIN", "COMMIT_LEAD", "STEADY_RHO"):
        expected.append((getattr(H, "SBD_REG_" + name), getattr(H, "SBD_RST_" + name)))
    expected.append((H.SBD_REG_REFINED_LOADING, H.SBD_RST_REFINED_LOADING))
    for name in ("DISCARD_TDD", "DISCARD_OBS", "DISCARD_CLIP", "DISCARD_LOWPWR",
                 "DISCARD_UNSTEADY", "ALIGN_DELAY", "GAIN_I", "GAIN_Q", "DC_I", "DC_Q", "RECIP_I",
                 "RECIP_Q", "RECIP_SHIFT", "ITER_CYCLES", "UNREFINED_ERR"):
        expected.append((getattr(H, "SBD_REG_" + name), 0))
    expected += [(H.SBD_REG_FARROW(k), 0) for k in range(4)]
    for k in range(loop.CHAINS):
        for name, value in (("CFR_CTRL", H.SBD_RST_CFR_CTRL), ("ACT_CTRL", H.SBD_RST_ACT_CTRL),
                            ("ACT_TAPS", H.SBD_RST_ACT_TAPS), ("ACT_STATUS", 0),
                            ("COMMIT_BEAT", 0), ("GAIN_LIMIT", H.SBD_RST_GAIN_LIMIT)):
            expected.append((H.SBD_CHAIN_REG(k, getattr(H, "SBD_REG_" + name)), value))
    # The beat counter is zero in the first cycle after reset, the setup cycle
    # of the first read, and reads are two cycles apart
    for position, (addr, value) in enumerate(expected):
        if value is None:
            script.read(addr, MAX32, 2 * (position + 1), label=(tag, "beat_count"))
        else:
            script.read(addr, MAX32, value)

    # Current and previous coefficients return to the identity postdistorter
    identity = [1 << 14] + [0] * (2 * am.COLUMNS - 1)
    for memory in (lc.MEM_CURRENT, lc.MEM_PREVIOUS):
        script.write(H.SBD_REG_MEM_ADDR, chain << H.SBD_MEM_ADDR_CHAIN_SHIFT
                     | memory << H.SBD_MEM_ADDR_MEM_SHIFT)
        for word in identity:
            script.read(H.SBD_REG_MEM_DATA, MAX32, word)

    # Pending coefficients and solution, compared with zero by check_cleared
    read_solver_memories(script, tag, chain)
    script.at(script.cycle + DUMP_LENGTH)


def read_solver_memories(script, tag, chain):
    for _, memory, length in SOLVER_MEMORIES:
        lc.read_memory(script, chain, memory, length, tag)


def prepare_chain(script, chain, coef):
    """Coefficients and their tables in both banks, then bypass off.

    The beat counter restarts at every reset, so the swap uses a point in the
    past, which is taken at once as a late commit.
    """
    script.write(H.SBD_CHAIN_REG(chain, H.SBD_REG_ACT_CTRL), H.SBD_ACT_CTRL_BYPASS)
    lc.write_coefficients(script, chain, coef)
    gains, slopes = lc.chain_tables(coef, lc.RESET_TAPS, 0)
    status = H.SBD_CHAIN_REG(chain, H.SBD_REG_ACT_STATUS)
    loop.load_tables(script, chain, gains, slopes)
    script.write(H.SBD_CHAIN_REG(chain, H.SBD_REG_COMMIT_BEAT), 0)
    script.write(H.SBD_CHAIN_REG(chain, H.SBD_REG_COMMIT), 0)
    script.wait(status, H.SBD_ACT_STATUS_PENDING, 0, 2000)
    loop.load_tables(script, chain, gains, slopes)
    script.read(status, 0xF, H.SBD_ACT_STATUS_BANK | H.SBD_ACT_STATUS_LOADED0
                | H.SBD_ACT_STATUS_LOADED1)
    script.write(H.SBD_CHAIN_REG(chain, H.SBD_REG_ACT_CTRL), 0)


def run_to_step(script, tag, chain, step):
    """Start the engine on a prepared chain and wait until SEQ_STATUS shows the step."""
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)
    if step == H.SBD_STEP_INIT:
        script.write(H.SBD_REG_SEQ_CTRL, chain << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
        script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_INIT)
    else:
        script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_SINGLE | chain << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
        script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)

    # Decide is long enough to catch only when it swaps back, so the verify
    # capture after the commit is made to fail on the power floor
    if step == H.SBD_STEP_DECIDE:
        script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_STEP_MASK, H.SBD_STEP_COMMIT,
                    lc.ITER_TIMEOUT, label=(tag, "commit"))
        script.write(H.SBD_REG_LOW_POWER, MAX32)
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_STEP_MASK, step, lc.ITER_TIMEOUT,
                label=(tag, "step"))


def step_chain(step):
    return step % loop.CHAINS


def sequencer_script():
    script = loop.Script()
    configure(script)
    for step in sorted(STEP_NAMES):
        tag = STEP_NAMES[step]
        chain = step_chain(step)
        prepare_chain(script, chain, lc.coefficients(lc.RESET_TAPS, step))
        script.write(H.SBD_REG_COMMIT_LEAD, H.SBD_COMMIT_LEAD_MAX)
        run_to_step(script, tag, chain, step)
        script.reset(RESET_LENGTH)
        reset_reads(script, tag, chain)
        configure(script)

    # A stop still pending at the end of correlate
    tag = "stop_pending"
    chain = 2
    prepare_chain(script, chain, lc.coefficients(lc.RESET_TAPS, 12))
    run_to_step(script, tag, chain, H.SBD_STEP_CORRELATE)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_STOP)
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "stopping"))
    script.reset(RESET_LENGTH)
    reset_reads(script, tag, chain)
    configure(script)

    # A whole iteration after the last reset
    tag = "after"
    chain = 1
    prepare_chain(script, chain, lc.coefficients(lc.RESET_TAPS, 40))
    li.arm(script, H.SBD_IRQ_ITER_DONE)
    li.single(script, tag, chain)
    li.finish(script, tag, chain)
    script.read(H.SBD_REG_IRQ_STATUS, label=(tag, "irq"))

    # Its solve results, then a reset with the engine idle that must clear them
    read_solver_memories(script, tag, chain)
    script.reset(RESET_LENGTH)
    reset_reads(script, "idle", chain)
    return script


def check_dump(check, tag, window, first, stims):
    """In bypass with the CFR off, every chain puts out its input 148 cycles on."""
    start, length = window["start"], window["length"]
    cycles = start + np.arange(length)
    for chain in range(loop.CHAINS):
        valid, dac, _ = window["chains"][chain]
        beats, stim_valid = stims[chain]
        source = (cycles - sm.DP_LAT) % loop.PERIOD
        lost = cycles <= first + sm.DP_LAT
        want_valid = np.where(lost, False, stim_valid[source])
        want = np.where(want_valid[:, None, None], beats[source], 0)
        check(f"{tag}/chain{chain}_valid", np.array_equal(valid, want_valid),
              f"{int((valid != want_valid).sum())} of {length} cycles differ")
        wrong = int(np.any(dac != want, axis=(1, 2)).sum())
        check(f"{tag}/chain{chain}_bypass", wrong == 0 and lost.any() and (~lost).any(),
              f"{wrong} beats differ, window from {start}, first cycle after reset {first}")


def check_cleared(check, tag, group):
    for name, memory, length in SOLVER_MEMORIES:
        words = group["words"].get(memory, [])
        set_words = sum(1 for word in words if word)
        check(f"{tag}/{name}_cleared", len(words) == length and set_words == 0,
              f"{set_words} of {len(words)} words non-zero after the reset")


def check_written(check, tag, group):
    """Solve results before the idle reset, so that clearing them is a real change."""
    for name, memory, length in SOLVER_MEMORIES:
        words = group["words"].get(memory, [])
        set_words = sum(1 for word in words if word)
        check(f"{tag}/{name}_written", len(words) == length and set_words > 0,
              f"{set_words} of {len(words)} words non-zero before the idle reset")


def check_sequencer(groups, check, folder):
    stims = [loop.stimulus(chain) for chain in range(loop.CHAINS)]
    windows = loop.read_dumps(folder)
    resets = [STEP_NAMES[step] for step in sorted(STEP_NAMES)] + ["stop_pending", "idle"]
    check("dump_windows", len(windows) == len(resets)
          and all(w["complete"] for w in windows),
          f"{len(windows)} windows")
    for step, tag in STEP_NAMES.items():
        regs = groups[tag]["regs"]
        check(f"{tag}/reached", regs["step"] & H.SBD_SEQ_STATUS_STEP_MASK == step
              and regs["step"] & H.SBD_SEQ_STATUS_BUSY, f"SEQ_STATUS {regs['step']:08x}")
    for index, tag in enumerate(resets):
        group = groups[tag]
        check(f"{tag}/beat_count", group["regs"]["beat_count"] == 10,
              f"BEAT_COUNT {group['regs']['beat_count']} in the tenth cycle after the reset")
        check_cleared(check, tag, group)
        if index < len(windows):
            check_dump(check, tag, windows[index], group["cycles"]["after_reset"] - 1, stims)
    stopping = groups["stop_pending"]["regs"]["stopping"]
    check("stop_pending/pending", stopping & H.SBD_SEQ_STATUS_STOP
          and stopping & H.SBD_SEQ_STATUS_STEP_MASK == H.SBD_STEP_CORRELATE,
          f"SEQ_STATUS {stopping:08x} before the reset")
    check_written(check, "after", groups["after"])
    regs = groups["after"]["regs"]
    li.started(check, "after", regs)
    bits = regs["irq"] & li.ENGINE
    check("after/iter_done", bits & H.SBD_IRQ_ITER_DONE
          and not bits & (H.SBD_IRQ_SKIPPED | H.SBD_IRQ_PIVOT_FAIL | H.SBD_IRQ_ALIGN_FAIL),
          li.names(bits))
    check("after/iter_cycles", 0 < regs["iter_cycles"] <= lc.ITER_BUDGET,
          f"ITER_CYCLES {regs['iter_cycles']}")


CASES = {
    "reset_sequencer": (sequencer_script, check_sequencer),
}


if __name__ == "__main__":
    sys.exit(lc.main(__doc__, CASES))
