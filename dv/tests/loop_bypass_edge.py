#!/usr/bin/env python3
"""Bypass at the first and last beat of the verify capture before the commit."""
import sys

import numpy as np

import loop
import loop_cases as lc
import loop_control as lcon
import loop_irq as li
import loop_reset as lr
from cases_header import load_header

sm = loop.sm
H = load_header()
MAX32 = 0xFFFFFFFF

CHAIN = 0
SEED = 90
START_BEAT = 16384
SETTLE = 64
# Bypass of the clear runs is set in correlate, after the main capture, so that
# capture and the engine timing stay those of the calibration run
BYPASS_FROM = 100_000
STEP_TIMEOUT = 40_000
VERIFY_BEATS = lc.VERIFY_BEATS
# About where the verify capture before the commit lies after the start, used
# only to pick the stimulus period of the captured beats
VERIFY_NEAR = 193_700

# Run name: (bypass value written, write cycle relative to the first captured name N0, judged)
RUNS = {
    "set_last": (H.SBD_ACT_CTRL_BYPASS, VERIFY_BEATS - 2, False),
    "set_after": (H.SBD_ACT_CTRL_BYPASS, VERIFY_BEATS - 1, True),
    "clear_first": (0, -1, True),
    "clear_late": (0, 0, False),
}


def chain_reg(name):
    return H.SBD_CHAIN_REG(CHAIN, getattr(H, "SBD_REG_" + name))


def coefficients():
    return lc.coefficients(lc.RESET_TAPS, SEED)


def edge_script(run=None, first_name=None):
    """One iteration with the shortest settings. Without a run it is the calibration."""
    script = loop.Script()
    lr.configure(script)
    lr.prepare_chain(script, CHAIN, coefficients())
    script.write(H.SBD_REG_MU, 0)
    script.write(H.SBD_REG_RETRY, 1)
    script.write(H.SBD_REG_SETTLE, SETTLE)
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)
    script.write(H.SBD_REG_IRQ_ENABLE, li.ENGINE)
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_SINGLE | CHAIN << H.SBD_SEQ_CTRL_CHAIN_SHIFT)

    # Exact cycles from here to the bypass writes, with no wait in between
    offset = lc.align_to_beat(script, START_BEAT, ("run", "aligned"))
    script.go = script.cycle + offset
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
    judged = True
    if run is not None:
        value, relative, judged = RUNS[run]
        if value == 0:
            script.at(script.go + BYPASS_FROM - offset)
            script.write(chain_reg("ACT_CTRL"), H.SBD_ACT_CTRL_BYPASS)
        script.write_at = first_name + relative
        script.at(script.write_at - offset)
        script.write(chain_reg("ACT_CTRL"), value)

    # A judged capture leads to the commit, where a stop keeps the verify buffer
    if judged:
        script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_STEP_MASK, H.SBD_STEP_COMMIT,
                    STEP_TIMEOUT if run else lc.ITER_TIMEOUT, label=("run", "at_commit"))
        script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_STOP)
        script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, lc.IDLE_TIMEOUT,
                    label=("run", "idle"))
    else:
        script.wait(H.SBD_REG_IRQ_STATUS, li.ENGINE, 0, lc.ITER_TIMEOUT, not_equal=True,
                    label=("run", "event"))
        script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, lc.IDLE_TIMEOUT,
                    label=("run", "idle"))
    for name, addr in (("irq", H.SBD_REG_IRQ_STATUS), ("status", H.SBD_REG_SEQ_STATUS),
                       ("act_status", chain_reg("ACT_STATUS")), ("act_ctrl", chain_reg("ACT_CTRL"))):
        script.read(addr, label=("run", name))
    for name, addr in li.DISCARDS.items():
        script.read(addr, label=("run", name))
    lc.read_memory(script, CHAIN, lc.MEM_Z, 3 * VERIFY_BEATS, "run")
    lc.read_memory(script, CHAIN, lc.MEM_CURRENT, 2 * 24, "run")

    # The tables in use, seen on the DAC with bypass clear
    if run is not None:
        script.write(chain_reg("ACT_CTRL"), 0)
        lcon.settle_and_dump(script, "final", CHAIN)
    return script


def captured_name(script, words):
    """Name of the first beat in the verify buffer, and how many beats match the model x."""
    beats, _ = loop.stimulus(CHAIN)
    x = loop.model_drive(beats)
    captured = lc.capture_beats(words)
    runs = lc.find_run(x, captured) if len(captured) == VERIFY_BEATS else []
    if not runs:
        return None, 0
    index, matched = max(runs, key=lambda run: run[1])
    near = script.go + VERIFY_NEAR - sm.DP_LAT
    first_beat = index + loop.PERIOD * round((near - index) / loop.PERIOD)
    return first_beat + sm.ACT_NAME_OFS, matched


CALIBRATION = "bypass_edge_calibrate"


def calibrate(binary):
    """The name of the first captured beat from a run without a bypass write, once a test run."""
    script = edge_script()
    found = {}

    def analyse(groups, check, folder):
        regs = groups["run"]["regs"]
        li.check_discards(check, "calibrate", regs, {})
        name, matched = captured_name(script, groups["run"]["words"].get(lc.MEM_Z, []))
        check("calibrate/capture_is_x", matched == VERIFY_BEATS,
              f"{matched} of {VERIFY_BEATS} beats match the model x")
        if matched == VERIFY_BEATS:
            found["name"] = name
            print(f"  verify capture before the commit holds names {name} to "
                  f"{name + VERIFY_BEATS - 1}, {name - script.go} cycles after the start")

    def calibration():
        failed = lc.run_script(binary, CALIBRATION, script, analyse)
        return found.get("name"), failed

    return loop.shared(binary, CALIBRATION, script.text() + " ".join(lc.QUIET_RECEIVER),
                       calibration)


def check_run(script, run, first_name):
    value, relative, judged = RUNS[run]

    def analyse(groups, check, folder):
        group = groups["run"]
        regs = group["regs"]
        name, matched = captured_name(script, group["words"].get(lc.MEM_Z, []))
        check(f"{run}/capture_where_calibrated", matched == VERIFY_BEATS and name == first_name,
              f"buffer from name {name} ({matched} beats match), calibration {first_name}")
        bypassed = [n for n in range(first_name, first_name + VERIFY_BEATS)
                    if (n >= script.write_at + 1) == bool(value)]
        print(f"  {run}: ACT_CTRL {value} written at {script.write_at}, "
              f"{len(bypassed)} captured beats bypassed "
              f"({bypassed[0] if bypassed else '-'} to {bypassed[-1] if bypassed else '-'})")

        bits = regs["irq"] & li.ENGINE
        act = regs["act_status"] & 0xF
        loaded_both = H.SBD_ACT_STATUS_BANK | H.SBD_ACT_STATUS_LOADED0 | H.SBD_ACT_STATUS_LOADED1
        if judged:
            check(f"{run}/reached_commit", "at_commit" in group["cycles"])
            li.check_discards(check, run, regs, {})
            check(f"{run}/no_skip", not bits & H.SBD_IRQ_SKIPPED, li.names(bits))
        else:
            want = H.SBD_IRQ_ITER_DONE | H.SBD_IRQ_ROLLBACK | H.SBD_IRQ_SKIPPED
            check(f"{run}/rolled_back", bits == want,
                  f"got {li.names(bits)}, want {li.names(want)}")
            li.check_discards(check, run, regs, {"tdd": 1})
            li.check_idle(check, run, regs, 1 << CHAIN)
            # Nothing was swapped, and the abandoned shadow bank is not loaded
            want_act = loaded_both & ~H.SBD_ACT_STATUS_LOADED0
            check(f"{run}/shadow_dropped", act == want_act, f"ACT_STATUS {act:x}, want {want_act:x}")
        check(f"{run}/bypass_kept", regs["act_ctrl"] & 1 == bool(value),
              f"ACT_CTRL {regs['act_ctrl']:x}")
        current = lc.coefficient_values(group["words"][lc.MEM_CURRENT])
        check(f"{run}/coefficients", np.array_equal(current, coefficients()),
              lc.first_difference(current, coefficients()))
        windows = dict(zip(script.dump_tags, loop.read_dumps(folder)))
        lcon.check_dac(check, run, windows.get("final"), CHAIN, coefficients())
    return analyse


def run_case(binary, run):
    first_name, failed = calibrate(binary)
    if first_name is None:
        return ["calibration"] + failed
    script = edge_script(run, first_name)
    return lc.run_script(binary, f"bypass_edge_{run}", script, check_run(script, run, first_name))


CASES = {f"bypass_edge_{run}": run for run in RUNS}


def main():
    parser = loop.case_arguments(lc.argparse.ArgumentParser(description=__doc__), CASES)
    names = loop.chosen(parser.parse_args(), CASES)
    return loop.run_cases(names, lambda binary, name: run_case(binary, CASES[name]))


if __name__ == "__main__":
    sys.exit(main())
