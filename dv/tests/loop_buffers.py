#!/usr/bin/env python3
"""Capture buffers read back whole after one iteration, against the DAC and receiver beats."""
import math
import sys

import numpy as np

import loop
import loop_capture as lcap
import loop_cases as lc
from cases_header import load_header

H = load_header()
MAX32 = 0xFFFFFFFF

# m_obs_sel leaves zero for this chain, so the bench logs the cycle it takes it
CHAIN = 1
COEF_SEED = 8
SETTLE = 100
ITEMS = lc.CAPTURE_BEATS
ROW_ITEMS = 256
DUMP_CYCLES = 4096
# The stop is written well inside correlate, after the longest align (15,000
# cycles), so the iteration ends with the accumulators complete
STOP_AFTER_START = 20_000
IDLE_TIMEOUT = 250_000
TAG = "whole"

# Stop in align, on a noise drive and a receiver 71 samples behind chain 0
ALIGN_CHAIN = 0
ALIGN_SETTLE = 360
ALIGN_CLIP_MAX = 0xFFFF
ALIGN_TAG = "align"
NOISE_RMS = 5000
NOISE_SEED = 17
RECEIVER_DELAY = 71
# About 1 LSB rms on each ADC output (full scale 8192)
RECEIVER_NOISE_DBFS = -75
ALIGN_PLUSARGS = [f"+orx_delay={RECEIVER_DELAY - lc.ORX_REGISTERS}", "+orx_frac=0",
                  f"+orx_noise_dbfs={RECEIVER_NOISE_DBFS}"]


# Script

def buffers_script():
    script = lc.base_script()
    lc.prepare_chain(script, CHAIN, lc.RESET_TAPS, 0, lc.coefficients(lc.RESET_TAPS, COEF_SEED))
    script.write(H.SBD_REG_SETTLE, SETTLE)
    script.write(H.SBD_REG_RETRY, 1)
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_SINGLE | CHAIN << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)

    start = script.cycle
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
    # The dump goes one cycle ahead of the next access, or the bench skips its setup phase
    script.cmds.append(("DUMP", script.cycle - 1, DUMP_CYCLES, 1 << CHAIN))
    script.dump_tags.append(TAG)

    # No wait before the stop, so it lands at a fixed cycle whatever the engine
    # does, and an iteration that ended early leaves the script running
    script.at(start + STOP_AFTER_START)
    script.read(H.SBD_REG_SEQ_STATUS, label=(TAG, "stopping"))
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_STOP)
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, IDLE_TIMEOUT, label=(TAG, "idle"))

    for name, addr in [("irq", H.SBD_REG_IRQ_STATUS), ("status", H.SBD_REG_SEQ_STATUS)] \
            + list(lc.ALIGN_REGS.items()):
        script.read(addr, label=(TAG, name))
    lc.read_results(script, TAG, CHAIN)
    return script


def align_stop_script():
    # The bench resets the block before the first command
    script = loop.Script()
    script.write(H.SBD_REG_CLIP_MAX, ALIGN_CLIP_MAX)
    script.write(H.SBD_REG_SETTLE, ALIGN_SETTLE)
    script.write(H.SBD_REG_IRQ_ENABLE, loop.IRQ_ENGINE)
    script.write(H.SBD_REG_SEQ_CTRL,
                 H.SBD_SEQ_MODE_SINGLE | ALIGN_CHAIN << H.SBD_SEQ_CTRL_CHAIN_SHIFT)

    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
    script.cmds.append(("DUMP", script.cycle - 1, DUMP_CYCLES, 1 << ALIGN_CHAIN))
    script.dump_tags.append(ALIGN_TAG)

    # The stop is taken at the end of align, so the engine goes idle before correlate
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_STEP_MASK, H.SBD_STEP_ALIGN,
                lc.STEP_TIMEOUT, label=(ALIGN_TAG, "align"))
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_STOP)
    script.read(H.SBD_REG_SEQ_STATUS, label=(ALIGN_TAG, "stopping"))
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, lc.IDLE_TIMEOUT,
                label=(ALIGN_TAG, "idle"))

    for name, addr in [("irq", H.SBD_REG_IRQ_STATUS), ("status", H.SBD_REG_SEQ_STATUS)] \
            + list(lc.ALIGN_REGS.items()):
        script.read(addr, label=(ALIGN_TAG, name))
    for memory in (lc.MEM_Z, lc.MEM_Y):
        lc.read_memory(script, ALIGN_CHAIN, memory, 3 * ITEMS, ALIGN_TAG)
    return script


def noise_stimulus(chain):
    """Complex Gaussian beats of NOISE_RMS on every chain, valid in every cycle."""
    rng = np.random.default_rng([NOISE_SEED, chain])
    beats = np.rint(rng.normal(0.0, NOISE_RMS / math.sqrt(2), (loop.PERIOD, 3, 2)))
    return np.clip(beats, -32768, 32767).astype(np.int64), np.ones(loop.PERIOD, bool)


# Bench logs

def dac_words(folder, chain):
    """m_dac_data of the chain by cycle, as (valid, 96-bit word), from the dump window."""
    window = loop.read_dumps(folder)[0]
    valid, dac, _ = window["chains"][chain]
    halves = (dac[..., 0] & 0xFFFF) | (dac[..., 1] & 0xFFFF) << 16
    return {window["start"] + n: (int(valid[n]), sum(int(halves[n, lane]) << (32 * lane)
                                                     for lane in range(3)))
            for n in range(len(valid))}


# Expected words

def words_of(item):
    return [(item >> (32 * k)) & MAX32 for k in range(3)]


def y_item(samples):
    """Three 14-bit I and Q pairs, lane 0 in the low 28 bits, I below Q."""
    item = 0
    for lane, sample in enumerate(samples):
        i = int(sample.real) & 0x3FFF
        q = int(sample.imag) & 0x3FFF
        item |= (q << 14 | i) << (28 * lane)
    return item


def compare_words(check, name, got, want, first_cycle):
    wrong = [k for k, (g, w) in enumerate(zip(got, want)) if g != w]
    rows = sorted({k // 3 // ROW_ITEMS for k in wrong})
    detail = f"{len(got)} words read for {len(want)}"
    if wrong:
        k = wrong[0]
        detail += (f", {len(wrong)} differ in item rows {rows}, first word {k} (item {k // 3}, "
                   f"cycle {first_cycle + k // 3}) read {got[k]:08x} for {want[k]:08x}")
    check(name, len(got) == len(want) and not wrong, detail)


# Checks

def check_capture(check, tag, group, folder, chain, select, settle):
    """Buffers read back against the DAC and receiver beats of the capture window.

    The first beat of the main capture is on m_dac_data in cycle select + settle + 20,
    select being the cycle in which m_obs_sel takes the chain. Returns False when
    the window is not in the logs.
    """
    first = select + settle + 20
    cycles = range(first, first + ITEMS)
    dac = dac_words(folder, chain)
    obs = lcap.read_obs(folder)
    dumped = all(cycle in dac and cycle in obs for cycle in cycles)
    check(f"{tag}/window_in_dump", dumped, f"capture in cycles {first} to {cycles[-1]}")
    if not dumped:
        return False
    check(f"{tag}/dac_valid", all(dac[cycle][0] for cycle in cycles))

    want_z = [word for cycle in cycles for word in words_of(dac[cycle][1])]
    want_y = [word for cycle in cycles for word in words_of(y_item(obs[cycle][1]))]
    compare_words(check, f"{tag}/z_is_dac", group["words"][lc.MEM_Z], want_z, first)
    compare_words(check, f"{tag}/y_is_obs", group["words"][lc.MEM_Y], want_y, first)
    return True


def check_buffers(script):
    def analyse(groups, check, folder):
        group = groups[TAG]
        regs = group["regs"]
        stopping = regs["stopping"]
        check(f"{TAG}/stopped_in_correlate", stopping & H.SBD_SEQ_STATUS_BUSY
              and stopping & H.SBD_SEQ_STATUS_STEP_MASK == H.SBD_STEP_CORRELATE,
              f"SEQ_STATUS {stopping:08x} {STOP_AFTER_START} cycles after the start")
        engine = regs["irq"] & loop.IRQ_ENGINE
        check(f"{TAG}/no_engine_event", not engine, loop.irq_names(engine))
        check(f"{TAG}/idle", not regs["status"] & H.SBD_SEQ_STATUS_BUSY,
              f"SEQ_STATUS {regs['status']:08x}")

        taken = [cycle for cycle, chain in lcap.read_selects(folder) if chain == CHAIN]
        check(f"{TAG}/select", len(taken) == 1, f"m_obs_sel took chain {CHAIN} in cycles {taken}")
        if len(taken) != 1 or not check_capture(check, TAG, group, folder, CHAIN, taken[0],
                                                 SETTLE):
            return

        # The engine streamed the buffers in align and correlate, the model takes the read-back
        m = lc.model_capture(group, lc.RESET_TAPS)
        lc.check_alignment(check, TAG, m)
        lc.check_accumulators(check, TAG, m)

    return analyse


def check_align_stop(script):
    def analyse(groups, check, folder):
        group = groups[ALIGN_TAG]
        regs = group["regs"]
        stopping = regs["stopping"]
        check(f"{ALIGN_TAG}/stopped_in_align",
              stopping & H.SBD_SEQ_STATUS_STOP
              and stopping & H.SBD_SEQ_STATUS_STEP_MASK == H.SBD_STEP_ALIGN,
              f"SEQ_STATUS {stopping:08x} after the stop")
        engine = regs["irq"] & loop.IRQ_ENGINE
        check(f"{ALIGN_TAG}/no_engine_event", not engine, loop.irq_names(engine))
        check(f"{ALIGN_TAG}/idle", not regs["status"] & H.SBD_SEQ_STATUS_BUSY,
              f"SEQ_STATUS {regs['status']:08x}")

        # m_obs_sel stays at its reset value of chain 0, so the bench logs no change.
        # No wait comes before the start, so its script cycle is the bench cycle C,
        # select begins in C + 1 and m_obs_sel takes the chain in C + 2.
        selects = lcap.read_selects(folder)
        check(f"{ALIGN_TAG}/select", selects == [(0, ALIGN_CHAIN)],
              f"m_obs_sel changes {selects}")
        start = next(command[1] for command in script.cmds
                     if command[0] == "W" and command[2] == H.SBD_REG_SEQ_CMD
                     and command[3] == H.SBD_SEQ_CMD_START)
        if not check_capture(check, ALIGN_TAG, group, folder, ALIGN_CHAIN, start + 2,
                             ALIGN_SETTLE):
            return

        # Delay search of the model on the words software read
        words = group["words"]
        m = lc.model_alignment(lc.z_samples(words[lc.MEM_Z]), lc.y_samples(words[lc.MEM_Y]),
                               regs, H.SBD_RST_ALIGN_RATIO)
        print(f"  ALIGN_DELAY read {regs['align_delay']:08x}, "
              f"model {m['mu'] << 16 | m['d_int']:08x}")
        lc.check_alignment(check, ALIGN_TAG, m, RECEIVER_DELAY)

    return analyse


def run_case(binary, name):
    case = CASES[name]
    built = case["script"]()
    return lc.run_script(binary, name, built, case["check"](built), case["stimulus"],
                         case["plusargs"])


CASES = {
    "buffers_whole": dict(script=buffers_script, check=check_buffers, stimulus=loop.stimulus,
                          plusargs=lc.QUIET_RECEIVER),
    "buffers_align_stop": dict(script=align_stop_script, check=check_align_stop,
                               stimulus=noise_stimulus, plusargs=ALIGN_PLUSARGS),
}


if __name__ == "__main__":
    sys.exit(lc.main(__doc__, CASES, run_case))
