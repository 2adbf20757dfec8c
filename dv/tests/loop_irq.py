#!/usr/bin/env python3
"""Closed-loop cases for the engine interrupt sources: status, enable, irq and write-one-to-clear."""
import sys

import numpy as np

import loop
import loop_cases as lc
import sbd_waveform as wf
from cases_header import load_header

sm = loop.sm
H = load_header()

ENGINE = H.SBD_IRQ_ITER_DONE | H.SBD_IRQ_ROLLBACK | H.SBD_IRQ_SKIPPED | H.SBD_IRQ_PIVOT_FAIL \
    | H.SBD_IRQ_ALIGN_FAIL
NAMES = {H.SBD_IRQ_ITER_DONE: "ITER_DONE", H.SBD_IRQ_ROLLBACK: "ROLLBACK",
         H.SBD_IRQ_SKIPPED: "SKIPPED", H.SBD_IRQ_PIVOT_FAIL: "PIVOT_FAIL",
         H.SBD_IRQ_ALIGN_FAIL: "ALIGN_FAIL"}
DISCARDS = {"tdd": H.SBD_REG_DISCARD_TDD, "obs": H.SBD_REG_DISCARD_OBS,
            "clip": H.SBD_REG_DISCARD_CLIP, "lowpwr": H.SBD_REG_DISCARD_LOWPWR,
            "unsteady": H.SBD_REG_DISCARD_UNSTEADY}

SKIP_CHAIN = 0
ALIGN_CHAIN = 1
PIVOT_CHAIN = 2
ROLLBACK_CHAIN = 3
STOP_CHAIN = 2
ALIGN_RATIO_MAX = 0xFF
# Below 128 counts a2 and a3 round to zero, so columns of A are empty
PIVOT_RMS = 0.005
DEFAULT_TRIES = H.SBD_RST_RETRY & H.SBD_RETRY_TRIES_MASK


def names(bits):
    return " ".join(name for bit, name in NAMES.items() if bits & bit) or "none"


# Script pieces

def arm(script, raised):
    """Every engine source but the expected ones enabled, nothing pending."""
    script.write(H.SBD_REG_IRQ_STATUS, 0xFFFFFFFF)
    script.write(H.SBD_REG_IRQ_ENABLE, ENGINE & ~raised)


def single(script, tag, chain):
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_SINGLE | chain << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "started"))


def finish(script, tag, chain):
    """Wait for the event and the idle engine, then read what the iteration left."""
    script.wait(H.SBD_REG_IRQ_STATUS, ENGINE, 0, lc.ITER_TIMEOUT, not_equal=True,
                label=(tag, "event"))
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, lc.IDLE_TIMEOUT,
                label=(tag, "idle"))
    for name, addr in (("status", H.SBD_REG_SEQ_STATUS), ("iter_cycles", H.SBD_REG_ITER_CYCLES),
                       ("act_status", H.SBD_CHAIN_REG(chain, H.SBD_REG_ACT_STATUS))):
        script.read(addr, label=(tag, name))
    for name, addr in DISCARDS.items():
        script.read(addr, label=(tag, name))
        script.write(addr, 0)


def irq_steps(script, tag, raised):
    """Masked, then each raised bit enabled alone and cleared by writing one to it.

    The irq checker compares irq with IRQ_STATUS and IRQ_ENABLE at every read
    of IRQ_STATUS, so each read below also checks the level of irq.
    """
    script.read(H.SBD_REG_IRQ_STATUS, label=(tag, "masked"))
    script.write(H.SBD_REG_IRQ_STATUS, ENGINE & ~raised)
    script.read(H.SBD_REG_IRQ_STATUS, label=(tag, "others_cleared"))
    for bit in NAMES:
        if not raised & bit:
            continue
        script.write(H.SBD_REG_IRQ_ENABLE, bit)
        script.read(H.SBD_REG_IRQ_ENABLE, label=(tag, f"enable_{NAMES[bit]}"))
        script.read(H.SBD_REG_IRQ_STATUS, label=(tag, f"enabled_{NAMES[bit]}"))
        script.write(H.SBD_REG_IRQ_STATUS, bit)
        script.read(H.SBD_REG_IRQ_STATUS, label=(tag, f"cleared_{NAMES[bit]}"))
    script.write(H.SBD_REG_IRQ_ENABLE, 0)


def check_irq_steps(check, tag, regs, raised, open_bits=0):
    """open_bits may be raised with the others where the specification does not say."""
    engine = {name: value & ENGINE for name, value in regs.items()}
    check(f"{tag}/raised", engine["masked"] & ~open_bits == raised,
          f"got {names(engine['masked'])}, want {names(raised)}")
    if engine["masked"] & open_bits:
        print(f"  info {tag}/raised also {names(engine['masked'] & open_bits)}")
    check(f"{tag}/w1c_others", engine["others_cleared"] == raised,
          f"{names(engine['others_cleared'])} after clearing the other bits")
    left = raised
    for bit, name in NAMES.items():
        if not raised & bit:
            continue
        check(f"{tag}/enable_{name}", regs[f"enable_{name}"] == bit,
              f"IRQ_ENABLE {regs[f'enable_{name}']:08x}")
        check(f"{tag}/enabled_{name}", engine[f"enabled_{name}"] == left,
              f"got {names(engine[f'enabled_{name}'])}")
        left &= ~bit
        check(f"{tag}/cleared_{name}", engine[f"cleared_{name}"] == left,
              f"got {names(engine[f'cleared_{name}'])}, want {names(left)}")


def check_discards(check, tag, regs, want):
    got = {name: regs[name] for name in DISCARDS}
    full = {name: want.get(name, 0) for name in DISCARDS}
    check(f"{tag}/discards", got == full, f"got {got}, want {full}")


def check_idle(check, tag, regs, skipped=0):
    status = regs["status"]
    check(f"{tag}/idle", status & (H.SBD_SEQ_STATUS_BUSY | H.SBD_SEQ_STATUS_STEP_MASK) == 0,
          f"SEQ_STATUS {status:08x}")
    field = (status & H.SBD_SEQ_STATUS_SKIP_MASK) >> H.SBD_SEQ_STATUS_SKIP_SHIFT
    if skipped is None:
        print(f"  info {tag}/skip_field SEQ_STATUS[19:16] {field:x}")
        return
    check(f"{tag}/skip_field", field == skipped, f"SEQ_STATUS[19:16] {field:x}, want {skipped:x}")


# A stop written at C leaves SEQ_STATUS no longer busy from cycle C + 3
STOP_BOUND = 3
STOP_READS = 4


def chain_reg(chain, name):
    """Address of a chain register by its header name, for example ACT_STATUS."""
    return H.SBD_CHAIN_REG(chain, getattr(H, "SBD_REG_" + name))


def wait_step(script, tag, step, name):
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_STEP_MASK, step, lc.ITER_TIMEOUT,
                label=(tag, name))


def stop_at_once(script, tag):
    """Write a stop at C, then read SEQ_STATUS with setup phases in C + 1, C + 3 and on."""
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_STOP)
    for index in range(STOP_READS):
        script.read(H.SBD_REG_SEQ_STATUS, label=(tag, f"stop{index}"))


def check_stop_at_once(check, tag, regs, step, step_name):
    """Stop pending in the given step at C + 1, busy clear by C + STOP_BOUND, then stop clear."""
    busy_step = H.SBD_SEQ_STATUS_BUSY | H.SBD_SEQ_STATUS_STEP_MASK
    reads = [regs[f"stop{index}"] for index in range(STOP_READS)]
    first = reads[0]
    check(f"{tag}/stop_in_{step_name}", first & H.SBD_SEQ_STATUS_STOP
          and first & busy_step == H.SBD_SEQ_STATUS_BUSY | step, f"SEQ_STATUS {first:08x}")
    setups = [2 * index + 1 for index in range(STOP_READS)]
    shown = "SEQ_STATUS " + ", ".join(f"C + {setup}: {value:08x}"
                                      for setup, value in zip(setups, reads))
    idle = [setup for setup, value in zip(setups, reads) if not value & busy_step]
    busy = [setup for setup in setups if setup not in idle]
    check(f"{tag}/idle_within_bound", idle and max(busy, default=0) < min(idle) <= STOP_BOUND,
          shown)
    check(f"{tag}/stop_cleared", not reads[-1] & H.SBD_SEQ_STATUS_STOP, shown)


def started(check, tag, regs):
    check(f"{tag}/started", regs["started"] & H.SBD_SEQ_STATUS_BUSY,
          f"SEQ_STATUS {regs['started']:08x} after the start")


# Skipped capture and failed alignment

def skip_align_script():
    script = lc.base_script()

    # Every try below the power floor, one try only
    tag = "skip"
    script.write(H.SBD_REG_LOW_POWER, 0xFFFFFFFF)
    script.write(H.SBD_REG_RETRY, 16 << H.SBD_RETRY_HOLDOFF_SHIFT | 1)
    arm(script, H.SBD_IRQ_SKIPPED)
    single(script, tag, SKIP_CHAIN)
    finish(script, tag, SKIP_CHAIN)
    irq_steps(script, tag, H.SBD_IRQ_SKIPPED)
    script.write(H.SBD_REG_LOW_POWER, H.SBD_RST_LOW_POWER)
    script.write(H.SBD_REG_RETRY, H.SBD_RST_RETRY)

    # A peak-to-mean ratio of almost 16 that no envelope correlation reaches
    tag = "align"
    script.write(H.SBD_REG_ALIGN_RATIO, ALIGN_RATIO_MAX)
    arm(script, H.SBD_IRQ_ALIGN_FAIL)
    single(script, tag, ALIGN_CHAIN)
    finish(script, tag, ALIGN_CHAIN)
    irq_steps(script, tag, H.SBD_IRQ_ALIGN_FAIL)
    lc.read_memory(script, ALIGN_CHAIN, H.SBD_MEM_Z, 3 * lc.CAPTURE_BEATS, tag)
    lc.read_memory(script, ALIGN_CHAIN, H.SBD_MEM_Y, 3 * lc.CAPTURE_BEATS, tag)
    script.write(H.SBD_REG_ALIGN_RATIO, H.SBD_RST_ALIGN_RATIO)

    # A stop in the capture step is pending until the step ends
    tag = "stop"
    arm(script, 0)
    single(script, tag, STOP_CHAIN)
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_STEP_MASK, H.SBD_STEP_CAPTURE,
                lc.STEP_TIMEOUT, label=(tag, "capture"))
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_STOP)
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "stopping"))
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, lc.IDLE_TIMEOUT,
                label=(tag, "idle"))
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "status"))
    script.read(H.SBD_REG_IRQ_STATUS, label=(tag, "irq"))
    return script


def check_skip_align(groups, check, folder):
    regs = groups["skip"]["regs"]
    started(check, "skip", regs)
    check_irq_steps(check, "skip", regs, H.SBD_IRQ_SKIPPED)
    check_discards(check, "skip", regs, {"lowpwr": 1})
    check_idle(check, "skip", regs, skipped=1 << SKIP_CHAIN)
    check("skip/iter_cycles", regs["iter_cycles"] == 0, f"ITER_CYCLES {regs['iter_cycles']}")

    # The adaptation model decides from the captured buffers whether alignment fails
    group = groups["align"]
    regs = group["regs"]
    z = lc.z_samples(group["words"][H.SBD_MEM_Z])
    y = lc.y_samples(group["words"][H.SBD_MEM_Y])
    fail = lc.am.peak_and_fraction(lc.am.xcorr(*lc.am.envelopes(z, y)), ALIGN_RATIO_MAX)[4]
    check("align/model_fails", fail, "" if fail else "the model aligns this capture")
    started(check, "align", regs)
    check_irq_steps(check, "align", regs, H.SBD_IRQ_ALIGN_FAIL)
    check_discards(check, "align", regs, {})
    check_idle(check, "align", regs)
    check("align/iter_cycles", regs["iter_cycles"] == 0, f"ITER_CYCLES {regs['iter_cycles']}")

    regs = groups["stop"]["regs"]
    stopping = regs["stopping"]
    check("stop/pending", stopping & H.SBD_SEQ_STATUS_STOP and stopping & H.SBD_SEQ_STATUS_BUSY
          and stopping & H.SBD_SEQ_STATUS_STEP_MASK == H.SBD_STEP_CAPTURE,
          f"SEQ_STATUS {stopping:08x} after the stop")
    status = regs["status"]
    check("stop/idle", status & (H.SBD_SEQ_STATUS_BUSY | H.SBD_SEQ_STATUS_STOP
                                 | H.SBD_SEQ_STATUS_STEP_MASK) == 0, f"SEQ_STATUS {status:08x}")
    failures = H.SBD_IRQ_SKIPPED | H.SBD_IRQ_PIVOT_FAIL | H.SBD_IRQ_ALIGN_FAIL
    check("stop/no_failure", not regs["irq"] & failures, names(regs["irq"] & ENGINE))


# Pivot failure

def pivot_stimulus(chain):
    if chain != PIVOT_CHAIN:
        return loop.stimulus(chain)
    iq = wf.ofdm_2x100(3 * loop.PERIOD, rms=PIVOT_RMS, seed=loop.SEEDS[chain], filtered=True)
    return wf.to_beats(iq), np.ones(loop.PERIOD, bool)


def pivot_script():
    script = lc.base_script()
    coef = lc.coefficients(lc.RESET_TAPS, 31)
    lc.prepare_chain(script, PIVOT_CHAIN, lc.RESET_TAPS, 0, coef)
    script.write(H.SBD_REG_LOW_POWER, 0)
    script.write(H.SBD_REG_REFINE, 0)
    tag = "pivot"
    arm(script, H.SBD_IRQ_PIVOT_FAIL)
    single(script, tag, PIVOT_CHAIN)
    finish(script, tag, PIVOT_CHAIN)
    irq_steps(script, tag, H.SBD_IRQ_PIVOT_FAIL)
    lc.read_memory(script, PIVOT_CHAIN, H.SBD_MEM_ACC, 6 * lc.ACC_ITEMS, tag)
    lc.read_memory(script, PIVOT_CHAIN, H.SBD_MEM_COEF, 2 * lc.am.COLUMNS, tag)
    return script


def check_pivot(groups, check, folder):
    group = groups["pivot"]
    regs = group["regs"]

    # A diagonal entry that is not positive before loading is a pivot failure
    items = lc.join_words(group["words"][H.SBD_MEM_ACC], 6)
    diagonal, address = [], 0
    for row in range(lc.am.COLUMNS):
        diagonal.append(lc.signed(items[address], 96))
        address += lc.am.COLUMNS - row
    empty = sum(1 for value in diagonal if value <= 0)
    check("pivot/empty_columns", empty > 0, f"{empty} diagonal entries of A not positive")
    started(check, "pivot", regs)
    check_irq_steps(check, "pivot", regs, H.SBD_IRQ_PIVOT_FAIL)
    check_discards(check, "pivot", regs, {})
    check_idle(check, "pivot", regs)
    check("pivot/iter_cycles", regs["iter_cycles"] == 0, f"ITER_CYCLES {regs['iter_cycles']}")
    lc.check_coefficients(check, "pivot/coefficients_kept", group["words"][H.SBD_MEM_COEF],
                          lc.coefficients(lc.RESET_TAPS, 31))


# Finished iteration rolled back by its verify capture

def rollback_script():
    script = lc.base_script()
    coef = lc.coefficients(lc.RESET_TAPS, 32)
    lc.prepare_chain(script, ROLLBACK_CHAIN, lc.RESET_TAPS, 0, coef)
    script.write(H.SBD_REG_REFINE, 0)
    script.write(H.SBD_REG_COMMIT_LEAD, H.SBD_COMMIT_LEAD_MAX)
    script.read(H.SBD_CHAIN_REG(ROLLBACK_CHAIN, H.SBD_REG_ACT_STATUS), label=("rollback", "before"))

    # Once the swap is requested, the power floor rises so that every try of
    # the verify capture after it is discarded
    tag = "rollback"
    raised = H.SBD_IRQ_ITER_DONE | H.SBD_IRQ_ROLLBACK
    arm(script, raised)
    single(script, tag, ROLLBACK_CHAIN)
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_STEP_MASK, H.SBD_STEP_COMMIT,
                lc.ITER_TIMEOUT, label=(tag, "commit"))
    script.write(H.SBD_REG_LOW_POWER, 0xFFFFFFFF)
    finish(script, tag, ROLLBACK_CHAIN)
    irq_steps(script, tag, raised)
    script.write(H.SBD_REG_LOW_POWER, H.SBD_RST_LOW_POWER)
    lc.read_memory(script, ROLLBACK_CHAIN, H.SBD_MEM_COEF, 2 * lc.am.COLUMNS, tag)
    return script


def check_rollback(groups, check, folder):
    group = groups["rollback"]
    regs = group["regs"]
    started(check, "rollback", regs)
    check("rollback/commit_step", regs["commit"] & H.SBD_SEQ_STATUS_STEP_MASK == H.SBD_STEP_COMMIT,
          f"SEQ_STATUS {regs['commit']:08x}")
    # The rollback rule names ROLLBACK and ITER_DONE, the discard rule marks a
    # chain skipped after its last try, so SKIPPED and the skip field are left open
    check_irq_steps(check, "rollback", regs, H.SBD_IRQ_ITER_DONE | H.SBD_IRQ_ROLLBACK,
                    open_bits=H.SBD_IRQ_SKIPPED)
    check_discards(check, "rollback", regs, {"lowpwr": DEFAULT_TRIES})
    check_idle(check, "rollback", regs, skipped=None)
    check("rollback/iter_cycles", 0 < regs["iter_cycles"] <= lc.ITER_BUDGET,
          f"ITER_CYCLES {regs['iter_cycles']}")

    # Swapped back to the bank of the old tables, old coefficients current again
    bank = H.SBD_ACT_STATUS_BANK
    check("rollback/bank", regs["act_status"] & (bank | H.SBD_ACT_STATUS_PENDING)
          == regs["before"] & bank, f"ACT_STATUS {regs['before']:x} before, "
          f"{regs['act_status']:x} after")
    lc.check_coefficients(check, "rollback/coefficients_restored",
                          group["words"][H.SBD_MEM_COEF], lc.coefficients(lc.RESET_TAPS, 32))


CASES = {
    "irq_skip_align": (skip_align_script, check_skip_align, loop.stimulus),
    "irq_pivot": (pivot_script, check_pivot, pivot_stimulus),
    "irq_done_rollback": (rollback_script, check_rollback, loop.stimulus),
}


if __name__ == "__main__":
    sys.exit(lc.main(__doc__, CASES))
