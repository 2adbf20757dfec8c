#!/usr/bin/env python3
"""Capture buffers read back whole after one iteration, against the DAC and receiver beats."""
import sys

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


# Bench logs

def dac_words(folder):
    """m_dac_data of the chain by cycle, as (valid, 96-bit word), from the dump window."""
    window = loop.read_dumps(folder)[0]
    valid, dac, _ = window["chains"][CHAIN]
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

        # First beat of the main capture on m_dac_data in cycle M + SETTLE + 20
        taken = [cycle for cycle, chain in lcap.read_selects(folder) if chain == CHAIN]
        check(f"{TAG}/select", len(taken) == 1, f"m_obs_sel took chain {CHAIN} in cycles {taken}")
        if len(taken) != 1:
            return
        first = taken[0] + SETTLE + 20
        cycles = range(first, first + ITEMS)
        dac = dac_words(folder)
        obs = lcap.read_obs(folder)
        dumped = all(cycle in dac and cycle in obs for cycle in cycles)
        check(f"{TAG}/window_in_dump", dumped, f"capture in cycles {first} to {cycles[-1]}")
        if not dumped:
            return
        check(f"{TAG}/dac_valid", all(dac[cycle][0] for cycle in cycles))

        want_z = [word for cycle in cycles for word in words_of(dac[cycle][1])]
        want_y = [word for cycle in cycles for word in words_of(y_item(obs[cycle][1]))]
        compare_words(check, f"{TAG}/z_is_dac", group["words"][lc.MEM_Z], want_z, first)
        compare_words(check, f"{TAG}/y_is_obs", group["words"][lc.MEM_Y], want_y, first)

        # The engine streamed the buffers in align and correlate, the model takes the read-back
        m = lc.model_capture(group, lc.RESET_TAPS)
        lc.check_alignment(check, TAG, m)
        lc.check_accumulators(check, TAG, m)

    return analyse


def run_case(binary, name):
    script, analyse = CASES[name]
    built = script()
    return lc.run_script(binary, name, built, analyse(built))


CASES = {"buffers_whole": (buffers_script, check_buffers)}


if __name__ == "__main__":
    sys.exit(lc.main(__doc__, CASES, run_case))
