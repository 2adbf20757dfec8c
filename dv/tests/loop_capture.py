#!/usr/bin/env python3
"""Main capture window at its edges: TDD, observation valid, clipped feedback and m_obs_sel."""
import os
import sys

import numpy as np

import loop
import loop_cases as lc
import loop_irq as li
from cases_header import load_header

sm = loop.sm
H = load_header()
MAX32 = 0xFFFFFFFF

CAPTURE_BEATS = lc.CAPTURE_BEATS
SETTLE = 100
# m_obs_sel changes before every capture but the third, which finds its chain selected
ITERATION_CHAINS = (2, 1, 1, 2)
# m_obs_sel takes the chain in the second select cycle, and the window opens SETTLE + 20 later
SELECT_AFTER_START = 2
WINDOW_AFTER_SELECT = SETTLE + 20
# Events of iteration i fall in cycle FIRST_EVENT + i * SPACING. The spacing is
# longer than one iteration and puts the four windows far apart within the
# stimulus period, so no window meets the event of another.
FIRST_EVENT = 12288
SPACING = 24576
CALIBRATION_START = FIRST_EVENT - 1500
DUMP_CYCLES = 4096
EDGE_BEATS = 8
# Checked this long after the end of the window, when a kept capture is still in align
JUDGE_AFTER = 1000
IDLE_TIMEOUT = 40_000
ORX_DELAY = lc.ORX_REGISTERS + lc.ORX_DELAY + lc.ORX_FRAC

# Event cycle relative to the first captured cycle N0, per iteration
EDGES = {"before": -1, "first": 0, "last": CAPTURE_BEATS - 1, "after": CAPTURE_BEATS}
EDGE_ORDER = ("before", "first", "last", "after")

# Run name: (CLIP_MAX per edge, discards expected per edge). A one-beat TDD gap
# just before the window leaves every captured DAC beat valid, but the receiver
# output of that beat arrives inside the window with tvalid low.
RUNS = {
    "tdd": ({}, {"before": {"obs": 1}, "first": {"tdd": 1}, "last": {"tdd": 1}, "after": {}}),
    "obs": ({}, {"before": {}, "first": {"obs": 1}, "last": {"obs": 1}, "after": {}}),
    "rail": ({"before": 0, "first": 2, "last": 2, "after": 0},
             {"before": {}, "first": {"clip": 1}, "last": {"clip": 1}, "after": {}}),
}


def edge_event(index):
    return FIRST_EVENT + index * SPACING


# Script

def iteration(script, index, go, clip_max, judge_at=None):
    """One single iteration with one try, started exactly at cycle go, stopped in align."""
    tag = f"it{index}"
    chain = ITERATION_CHAINS[index]
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_SINGLE | chain << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)
    script.write(H.SBD_REG_CLIP_MAX, clip_max)
    offset = lc.align_to_beat(script, (go - 64) & ~15, (tag, "aligned"), 2 * SPACING)
    script.at(go - offset)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
    # The dump goes one cycle ahead of the next access, or the bench skips its setup phase
    script.cmds.append(("DUMP", script.cycle - 1, DUMP_CYCLES, 1 << chain))
    script.dump_tags.append(tag)

    # A kept capture is in align by now, a discarded one has ended the iteration
    if judge_at is None:
        script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_STEP_MASK, H.SBD_STEP_ALIGN,
                    DUMP_CYCLES, label=(tag, "judged"))
    else:
        script.at(judge_at - offset)
        script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "judged"))
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_STOP)
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, IDLE_TIMEOUT, label=(tag, "idle"))

    for name, addr in (("irq", H.SBD_REG_IRQ_STATUS), ("status", H.SBD_REG_SEQ_STATUS),
                       ("align_delay", H.SBD_REG_ALIGN_DELAY)):
        script.read(addr, label=(tag, name))
    for name, addr in li.DISCARDS.items():
        script.read(addr, label=(tag, name))
        script.write(addr, 0)
    for memory in (lc.MEM_Z, lc.MEM_Y):
        for first in (0, CAPTURE_BEATS - EDGE_BEATS):
            script.write(H.SBD_REG_MEM_ADDR, chain << H.SBD_MEM_ADDR_CHAIN_SHIFT
                         | memory << H.SBD_MEM_ADDR_MEM_SHIFT | 3 * first)
            for word in range(3 * EDGE_BEATS):
                script.read(H.SBD_REG_MEM_DATA, label=(tag, (memory, first), word))


def base_script(run=None):
    script = lc.base_script()
    script.write(H.SBD_REG_SETTLE, SETTLE)
    script.write(H.SBD_REG_RETRY, 1)
    script.write(H.SBD_REG_IRQ_ENABLE, li.ENGINE)
    return script


def calibration_script():
    script = base_script()
    for index in range(len(ITERATION_CHAINS)):
        iteration(script, index, CALIBRATION_START + index * SPACING, H.SBD_RST_CLIP_MAX)
    return script


def edge_script(run, first_cycles):
    clip_max, _ = RUNS[run]
    script = base_script()
    script.go = []
    for index, edge in enumerate(EDGE_ORDER):
        first = edge_event(index) - EDGES[edge]
        go = first - first_cycles[index]
        script.go.append(go)
        iteration(script, index, go, clip_max.get(edge, H.SBD_RST_CLIP_MAX),
                  judge_at=first + CAPTURE_BEATS + JUDGE_AFTER)
    return script


def edge_stimulus(run):
    """The drive of every chain, with a one-beat TDD gap at each event for the tdd run."""
    def stimulus(chain):
        beats, valid = loop.stimulus(chain)
        if run == "tdd":
            valid = valid.copy()
            for index, each in enumerate(ITERATION_CHAINS):
                if each == chain:
                    valid[(edge_event(index) - sm.DP_LAT) % loop.PERIOD] = False
        return beats, valid
    return stimulus


def edge_plusargs(run):
    if run == "obs":
        return [f"+orx_dropout_start={edge_event(0) - 1}", "+orx_dropout_cycles=1",
                f"+orx_dropout_every={SPACING}"]
    if run == "rail":
        return [f"+orx_rail_start={edge_event(0) - 1}", "+orx_rail_cycles=1",
                f"+orx_rail_every={SPACING}"]
    return []


# Logs of the bench

def read_obs(folder):
    """Observation beats of the dump windows by cycle, as (tvalid, samples (3,) complex)."""
    beats = {}
    with open(os.path.join(folder, "obs.txt")) as handle:
        for line in handle:
            cycle, valid, data = line.split()
            word = int(data, 16)
            samples = [complex(lc.signed(word >> (32 * lane), 16),
                               lc.signed(word >> (32 * lane + 16), 16)) for lane in range(3)]
            beats[int(cycle)] = (int(valid), np.array(samples))
    return beats


def read_selects(folder):
    with open(os.path.join(folder, "obs_sel.txt")) as handle:
        return [tuple(int(field) for field in line.split()) for line in handle]


def select_at(changes, cycle):
    value = None
    for when, chain in changes:
        if when > cycle:
            break
        value = chain
    return value


def buffer_beats(group, memory, first):
    words = group["words"].get((memory, first), [])
    if memory == lc.MEM_Z:
        samples = lc.z_samples(words)
    else:
        samples = lc.y_samples(words)
    return samples.reshape(-1, 3)


def locate(window, chain, z_first):
    """DAC cycle of the first captured beat, found in the dump of the iteration."""
    _, dac, _ = window["chains"][chain]
    samples = dac[..., 0] + 1j * dac[..., 1]
    hits = [row for row in range(len(samples) - EDGE_BEATS + 1)
            if np.array_equal(samples[row:row + EDGE_BEATS], z_first)]
    return [window["start"] + row for row in hits]


def check_buffers(check, tag, group, window, obs, chain, first_cycle, discarded=False):
    """Both ends of the z and y buffers against m_dac_data and s_axis_obs_tdata of the same cycles.

    A discarded capture stays in the buffers, so its beats are compared too,
    except those with m_dac_valid or s_axis_obs_tvalid low.
    """
    _, dac, _ = window["chains"][chain]
    valid_dac = window["chains"][chain][0]
    dac = dac[..., 0] + 1j * dac[..., 1]
    for first in (0, CAPTURE_BEATS - EDGE_BEATS):
        cycles = first_cycle + first + np.arange(EDGE_BEATS)
        rows = cycles - window["start"]
        if rows[-1] >= len(dac):
            check(f"{tag}/window_in_dump_{first}", False, f"cycle {cycles[-1]} past the dump")
            continue
        z = buffer_beats(group, lc.MEM_Z, first)
        y = buffer_beats(group, lc.MEM_Y, first)
        seen = [obs.get(int(cycle)) for cycle in cycles]
        if discarded:
            keep = [k for k, beat in enumerate(seen)
                    if valid_dac[rows[k]] and beat is not None and beat[0] == 1]
        else:
            keep = list(range(EDGE_BEATS))
        check(f"{tag}/z_is_dac_{first}", len(keep) >= EDGE_BEATS - 1
              and np.array_equal(z[keep], dac[rows[keep]]) and valid_dac[rows[keep]].all(),
              f"beats {first} to {first + EDGE_BEATS - 1} from DAC cycle {cycles[0]}, "
              f"{len(keep)} compared")
        same = all(seen[k] is not None and seen[k][0] == 1 and np.array_equal(seen[k][1], y[k])
                   for k in keep)
        check(f"{tag}/y_is_obs_{first}", same,
              f"y beats {first} to {first + EDGE_BEATS - 1} against s_axis_obs in cycles "
              f"{cycles[0]} to {cycles[-1]}")

        # Bits 84 to 95 of every y item read as zero
        words = group["words"].get((lc.MEM_Y, first), [])
        high = [word for word in words[2::3] if int(word) >> 20]
        check(f"{tag}/y_top_bits_{first}", len(words) == 3 * EDGE_BEATS and not high,
              f"{len(words)} words, top bits set in {[hex(int(word)) for word in high]}")


def check_select(check, tag, changes, chain, first_cycle, first_start):
    """m_obs_sel names the chain from SETTLE cycles before the window to its end."""
    before = [(when, value) for when, value in changes if when <= first_start]
    check("select/zero_until_start", all(value == 0 for _, value in before),
          f"m_obs_sel before the first start {before}")
    last = max((when for when, _ in changes if when <= first_cycle + CAPTURE_BEATS - 1),
               default=None)
    held = select_at(changes, first_cycle + CAPTURE_BEATS - 1) == chain
    check(f"{tag}/select_held", held and last is not None
          and first_cycle - last >= SETTLE,
          f"m_obs_sel {select_at(changes, first_cycle)} from cycle {last}, "
          f"window from {first_cycle}, SETTLE {SETTLE}")


def check_select_changes(check, changes, starts, firsts):
    """m_obs_sel changes only in select and keeps its chain while idle, and every window
    opens SETTLE + 20 cycles after the select cycle, whether the chain changed or not."""
    want = [(0, 0)]
    for start, chain in zip(starts, ITERATION_CHAINS):
        if chain != want[-1][1]:
            want.append((start + SELECT_AFTER_START, chain))
    check("select/changes", list(changes) == want, f"got {changes}, want {want}")
    for index, (start, first) in enumerate(zip(starts, firsts)):
        select = start + SELECT_AFTER_START
        check(f"it{index}/settle", first - select == WINDOW_AFTER_SELECT,
              f"window {first - select} cycles after the select cycle {select}, "
              f"want {WINDOW_AFTER_SELECT}, chain {ITERATION_CHAINS[index]}")


def check_delay(check, tag, regs):
    word = regs["align_delay"]
    delay = (word & 0xFF) + ((word >> 16) & 0xFFFF) / 2 ** 16
    check(f"{tag}/align_delay", word & 0xFF == int(ORX_DELAY)
          and abs(delay - ORX_DELAY) <= lc.DELAY_TOLERANCE,
          f"{delay:.4f} samples, receiver {ORX_DELAY:.2f}")


# Calibration

CALIBRATION = "capture_edge_calibrate"


def calibrate(binary):
    """First captured cycle of every iteration without events, once a test run."""
    script = calibration_script()
    found = {}

    def analyse(groups, check, folder):
        windows = dict(zip(script.dump_tags, loop.read_dumps(folder)))
        obs = read_obs(folder)
        changes = read_selects(folder)
        firsts = []
        for index, chain in enumerate(ITERATION_CHAINS):
            tag = f"it{index}"
            group = groups[tag]
            regs = group["regs"]
            li.check_discards(check, tag, regs, {})
            check(f"{tag}/no_event", regs["irq"] & li.ENGINE == 0, li.names(regs["irq"] & li.ENGINE))
            check(f"{tag}/judged_in_align",
                  regs["judged"] & H.SBD_SEQ_STATUS_STEP_MASK == H.SBD_STEP_ALIGN)
            check_delay(check, tag, regs)
            window = windows.get(tag)
            hits = locate(window, chain, buffer_beats(group, lc.MEM_Z, 0)) if window else []
            check(f"{tag}/found_in_dump", len(hits) == 1, f"{len(hits)} places")
            if len(hits) != 1:
                return
            check_buffers(check, tag, group, window, obs, chain, hits[0])
            check_select(check, tag, changes, chain, hits[0], CALIBRATION_START)
            firsts.append(hits[0] - (CALIBRATION_START + index * SPACING))
            print(f"  {tag}: chain {chain}, window from DAC cycle {hits[0]}, "
                  f"{firsts[-1]} cycles after the start")
        found["firsts"] = firsts
        starts = [CALIBRATION_START + index * SPACING for index in range(len(ITERATION_CHAINS))]
        check_select_changes(check, changes, starts, [start + first
                                                     for start, first in zip(starts, firsts)])

    def calibration():
        failed = lc.run_script(binary, CALIBRATION, script, analyse)
        return found.get("firsts"), failed

    return loop.shared(binary, CALIBRATION, script.text() + " ".join(lc.QUIET_RECEIVER),
                       calibration)


def check_run(script, run, first_cycles):
    _, expected = RUNS[run]

    def analyse(groups, check, folder):
        windows = dict(zip(script.dump_tags, loop.read_dumps(folder)))
        obs = read_obs(folder)
        changes = read_selects(folder)
        for index, edge in enumerate(EDGE_ORDER):
            tag = edge
            group = groups[f"it{index}"]
            regs = group["regs"]
            chain = ITERATION_CHAINS[index]
            first = script.go[index] + first_cycles[index]
            want = expected[edge]
            window = windows.get(f"it{index}")
            hits = locate(window, chain, buffer_beats(group, lc.MEM_Z, 0)) if window else []
            print(f"  {tag}: event in cycle {edge_event(index)}, window calibrated from {first}, "
                  f"buffer found from {hits}")
            li.check_discards(check, tag, regs, want)
            bits = regs["irq"] & li.ENGINE
            field = (regs["status"] & H.SBD_SEQ_STATUS_SKIP_MASK) >> H.SBD_SEQ_STATUS_SKIP_SHIFT
            if want:
                check(f"{tag}/skipped", bits == H.SBD_IRQ_SKIPPED,
                      f"got {li.names(bits)}, want SKIPPED")
                # Each single iteration is a round, so only its own chain shows
                check(f"{tag}/skip_bit", field == 1 << chain, f"SEQ_STATUS[19:16] {field:x}")
                if window:
                    check_buffers(check, tag, group, window, obs, chain, first, discarded=True)
                else:
                    check(f"{tag}/dumped", False, "no dump of the window")
            else:
                check(f"{tag}/skip_cleared", field == 0, f"SEQ_STATUS[19:16] {field:x}")
                check(f"{tag}/kept", bits == 0 and regs["judged"] & H.SBD_SEQ_STATUS_STEP_MASK
                      == H.SBD_STEP_ALIGN, f"{li.names(bits)}, SEQ_STATUS {regs['judged']:08x} "
                      f"{JUDGE_AFTER} cycles after the window")
                check(f"{tag}/where_calibrated", hits == [first], f"found {hits}, want {first}")
                if hits == [first]:
                    check_buffers(check, tag, group, window, obs, chain, first)
                check_delay(check, tag, regs)
            check(f"{tag}/idle", regs["status"] & (H.SBD_SEQ_STATUS_BUSY
                                                  | H.SBD_SEQ_STATUS_STEP_MASK) == 0,
                  f"SEQ_STATUS {regs['status']:08x}")
            check_select(check, tag, changes, chain, first, script.go[0])
        check_select_changes(check, changes, script.go,
                             [go + first for go, first in zip(script.go, first_cycles)])
    return analyse


# Alignment results kept over a failed delay search

KEEP_CHAIN = 2
KEEP_STARTS = (FIRST_EVENT, FIRST_EVENT + SPACING, FIRST_EVENT + 4 * SPACING)
ALIGN_RATIO_MAX = 0xFF
# The receiver gain drops by 6 dB from just before the second start, so a fit
# published from the failed capture would read back about half the first gain
BURST_DB = -6.0
BURST_START = KEEP_STARTS[1] - 500
RATIO_SCALE = 16 * 259


def keep_script():
    script = base_script()
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_SINGLE | KEEP_CHAIN << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
    for tag, start, ratio in zip(("first", "failed", "again"), KEEP_STARTS,
                                 (lc.ALIGN_RATIO, ALIGN_RATIO_MAX, lc.ALIGN_RATIO)):
        script.write(H.SBD_REG_ALIGN_RATIO, ratio)
        script.write(H.SBD_REG_IRQ_STATUS, MAX32)
        lc.align_to_beat(script, start, (tag, "aligned"), 2 * SPACING)
        script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
        if tag == "failed":
            script.wait(H.SBD_REG_IRQ_STATUS, li.ENGINE, 0, 2 * SPACING, not_equal=True,
                        label=(tag, "event"))
        else:
            # A stop in align takes effect once the alignment has ended
            script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_STEP_MASK, H.SBD_STEP_ALIGN,
                        2 * SPACING, label=(tag, "align"))
            script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_STOP)
        script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, IDLE_TIMEOUT,
                    label=(tag, "idle"))
        for name, addr in [("irq", H.SBD_REG_IRQ_STATUS), ("status", H.SBD_REG_SEQ_STATUS),
                           ("iter_cycles", H.SBD_REG_ITER_CYCLES)] + list(lc.ALIGN_REGS.items()):
            script.read(addr, label=(tag, name))
        if tag == "failed":
            lc.read_memory(script, KEEP_CHAIN, lc.MEM_Z, 3 * CAPTURE_BEATS, tag)
            lc.read_memory(script, KEEP_CHAIN, lc.MEM_Y, 3 * CAPTURE_BEATS, tag)
    return script


def read_gain(regs):
    return complex(lc.signed(regs["gain_i"], 32), lc.signed(regs["gain_q"], 32)) / 2 ** 16


def check_keep(groups, check, folder):
    first, failed, again = (groups[tag]["regs"] for tag in ("first", "failed", "again"))
    for tag, regs in (("first", first), ("again", again)):
        bits = regs["irq"] & li.ENGINE
        check(f"{tag}/aligned", bits == 0, li.names(bits))
        check_delay(check, tag, regs)

    # The model fails the failed capture on the ratio alone
    group = groups["failed"]
    z = lc.z_samples(group["words"][lc.MEM_Z])
    y = lc.y_samples(group["words"][lc.MEM_Y])
    R = lc.am.xcorr(*lc.am.envelopes(z, y))
    fails_max = lc.am.peak_and_fraction(R, ALIGN_RATIO_MAX)[4]
    peak, _, d_int, mu, fails_reset = lc.am.peak_and_fraction(R, lc.ALIGN_RATIO)
    check("failed/model_fails", fails_max and not fails_reset,
          f"ratio {RATIO_SCALE * int(max(R)) / int(sum(R)):.1f} in Q4.4 units, "
          f"fails at {ALIGN_RATIO_MAX}: {fails_max}, at {lc.ALIGN_RATIO}: {fails_reset}")
    bits = failed["irq"] & li.ENGINE
    check("failed/align_fail", bits == H.SBD_IRQ_ALIGN_FAIL, li.names(bits))

    # Every alignment register still holds the results of the first capture
    changed = [name for name in lc.ALIGN_REGS if failed[name] != first[name]]
    check("failed/results_kept", not changed,
          ", ".join(f"{name} {first[name]:08x} -> {failed[name]:08x}" for name in changed))

    # The fit of the failed capture differs, so a published fit would have shown
    y1 = lc.am.farrow(y, d_int, lc.am.farrow_coefs(mu)[1])
    model_gain, _ = lc.am.gain_dc(z, y1)
    first_gain = read_gain(first)
    check("first/gain_read", first_gain != 0, f"G {first_gain:.4f} read after the first capture")
    if first_gain == 0:
        return
    ratio = abs(model_gain) / abs(first_gain)
    check("failed/fit_differs", abs(ratio - 0.5) < 0.05,
          f"|G| of the failed capture {ratio:.3f} of the first")
    ratio = abs(read_gain(again)) / abs(first_gain)
    check("again/published", abs(ratio - 0.5) < 0.05, f"|G| {ratio:.3f} of the first")


def run_keep(binary, name):
    return lc.run_script(binary, name, keep_script(), check_keep, loop.stimulus,
                         lc.QUIET_RECEIVER + [f"+orx_burst_db={BURST_DB}",
                                              f"+orx_burst_start={BURST_START}",
                                              f"+orx_burst_cycles={4 * SPACING}"])


def run_case(binary, run):
    if run == "align_kept":
        return run_keep(binary, "capture_align_kept")
    firsts, failed = calibrate(binary)
    if firsts is None or len(firsts) != len(ITERATION_CHAINS):
        return ["calibration"] + failed
    script = edge_script(run, firsts)
    return lc.run_script(binary, f"capture_edge_{run}", script, check_run(script, run, firsts),
                         edge_stimulus(run), lc.QUIET_RECEIVER + edge_plusargs(run))


CASES = {f"capture_edge_{run}": run for run in RUNS}
CASES["capture_align_kept"] = "align_kept"


def main():
    parser = loop.case_arguments(lc.argparse.ArgumentParser(description=__doc__), CASES)
    names = loop.chosen(parser.parse_args(), CASES)
    return loop.run_cases(names, lambda binary, name: run_case(binary, CASES[name]))


if __name__ == "__main__":
    sys.exit(main())
