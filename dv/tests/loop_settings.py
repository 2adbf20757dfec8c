#!/usr/bin/env python3
"""Closed-loop cases for the engine settings table and the event timing of the engine bits."""
import sys

import numpy as np

import loop
import loop_cases as lc
import loop_irq as li
import loop_outcomes as lo
import loop_reset as lr
from cases_header import load_header

sm = loop.sm
H = load_header()
MAX32 = 0xFFFFFFFF
STEP = H.SBD_SEQ_STATUS_STEP_MASK
BUSY = H.SBD_SEQ_STATUS_BUSY
START, STOP = H.SBD_SEQ_CMD_START, H.SBD_SEQ_CMD_STOP
# A wait matches up to one poll after the event it waits for
POLL = 16


def retry_word(tries, holdoff):
    return holdoff << H.SBD_RETRY_HOLDOFF_SHIFT | tries


def single_ctrl(chain):
    return H.SBD_SEQ_MODE_SINGLE | chain << H.SBD_SEQ_CTRL_CHAIN_SHIFT


def continuous_ctrl(mask):
    return H.SBD_SEQ_MODE_CONTINUOUS | mask << H.SBD_SEQ_CTRL_MASK_SHIFT


def chain_of(status):
    return (status & H.SBD_SEQ_STATUS_CHAIN_MASK) >> H.SBD_SEQ_STATUS_CHAIN_SHIFT


def wait_step(script, tag, name, step, timeout=lc.ITER_TIMEOUT):
    script.wait(H.SBD_REG_SEQ_STATUS, STEP, step, timeout, label=(tag, name))


def wait_idle(script, tag, timeout=lc.ITER_TIMEOUT):
    script.wait(H.SBD_REG_SEQ_STATUS, BUSY, 0, timeout, label=(tag, "idle"))


def trace(script, tag, cycles, addrs=(H.SBD_REG_SEQ_STATUS,)):
    """Back-to-back reads for about the given number of cycles, the addresses in turn."""
    for index in range(cycles // 2):
        script.read(addrs[index % len(addrs)], label=(tag, index))


def traced(group, addr_count=1, phase=0):
    """Reads of a trace as (cycle of the value, value), in order."""
    reads = [(index, group["cycles"][index] - 1, value) for index, value in group["regs"].items()
             if isinstance(index, int)]
    return [(cycle, value) for index, cycle, value in sorted(reads)
            if index % addr_count == phase]


def first_change(reads, predicate):
    """(last cycle read without, first cycle read with) the predicate, or None."""
    for (before, old), (after, new) in zip(reads, reads[1:]):
        if not predicate(old) and predicate(new):
            return before, after
    return None


def irq_rises(folder, after):
    cycles, levels = lo.irq_levels(folder)
    return [int(cycle) for cycle, level in zip(cycles, levels) if level and cycle > after]


def judge_visible(check, name, window, rise, what):
    """An event visible from the first cycle of a window (last read before, first read in)."""
    if window is None or rise is None:
        check(name, False, f"{what}: step change {window}, irq rise {rise}")
        return
    check(name, window[0] < rise <= window[1],
          f"irq rises in cycle {rise}, {what} between cycles {window[0]} and {window[1]}")


def read_discards(script, tag):
    for name, addr in li.DISCARDS.items():
        script.read(addr, label=(tag, name))
        script.write(addr, 0)


def end_reads(script, tag):
    for name, addr in (("irq", H.SBD_REG_IRQ_STATUS), ("status", H.SBD_REG_SEQ_STATUS),
                       ("iter_cycles", H.SBD_REG_ITER_CYCLES)):
        script.read(addr, label=(tag, name))
    read_discards(script, tag)
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)


def bits(regs):
    return regs["irq"] & li.ENGINE


# Sequencer: mode, mask and chain

# Every capture is below the power floor and has one try, so each iteration
# ends after select and capture with SKIPPED
QUICK_RETRY = retry_word(1, 64)
QUICK_SETTLE = 100
SEQ_FIRST_MASK = 0b0011
SEQ_NEXT = 3
SEQ_LAST = 2
SEQ_SINGLE = 1
SEQ_START_BEAT = 2 * loop.PERIOD
SEQ_START_CHAIN = 2
SEQ_LATE_CHAIN = 3
SEQ_IDLE_LOOK = 12000


def quick_settings(script):
    script.write(H.SBD_REG_LOW_POWER, MAX32)
    script.write(H.SBD_REG_RETRY, QUICK_RETRY)
    script.write(H.SBD_REG_SETTLE, QUICK_SETTLE)


def sequencer_script():
    script = loop.Script()
    lr.configure(script)
    quick_settings(script)
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)
    script.write(H.SBD_REG_IRQ_ENABLE, H.SBD_IRQ_SKIPPED)

    # Mask written in the capture of the first iteration chooses the next chain
    tag = "mask"
    script.write(H.SBD_REG_SEQ_CTRL, continuous_ctrl(SEQ_FIRST_MASK))
    script.write(H.SBD_REG_SEQ_CMD, START)
    wait_step(script, tag, "first_capture", H.SBD_STEP_CAPTURE)
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "first"))
    script.write(H.SBD_REG_SEQ_CTRL, continuous_ctrl(1 << SEQ_NEXT))
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "written_in"))

    # Mask written in select of that iteration leaves its chain and chooses the one after it
    script.wait(H.SBD_REG_SEQ_STATUS, STEP | H.SBD_SEQ_STATUS_CHAIN_MASK,
                SEQ_NEXT << H.SBD_SEQ_STATUS_CHAIN_SHIFT | H.SBD_STEP_SELECT, 4 * lc.CAPTURE_BEATS,
                label=(tag, "next_select"))
    script.write(H.SBD_REG_SEQ_CTRL, continuous_ctrl(1 << SEQ_LAST))
    wait_step(script, tag, "next_capture", H.SBD_STEP_CAPTURE, 4 * lc.CAPTURE_BEATS)

    # Single mode found at the end of a continuous iteration, chain field read then
    script.wait(H.SBD_REG_SEQ_STATUS, STEP | H.SBD_SEQ_STATUS_CHAIN_MASK,
                SEQ_LAST << H.SBD_SEQ_STATUS_CHAIN_SHIFT | H.SBD_STEP_SELECT,
                4 * lc.CAPTURE_BEATS, label=(tag, "last_select"))
    script.write(H.SBD_REG_SEQ_CTRL, single_ctrl(SEQ_SINGLE))
    wait_step(script, tag, "last_capture", H.SBD_STEP_CAPTURE, 4 * lc.CAPTURE_BEATS)

    # Continuous mode written in select of the single iteration does not keep the engine going
    script.wait(H.SBD_REG_SEQ_STATUS, STEP | H.SBD_SEQ_STATUS_CHAIN_MASK,
                SEQ_SINGLE << H.SBD_SEQ_STATUS_CHAIN_SHIFT | H.SBD_STEP_SELECT,
                4 * lc.CAPTURE_BEATS, label=(tag, "single_select"))
    script.write(H.SBD_REG_SEQ_CTRL, continuous_ctrl(0xF))
    wait_step(script, tag, "single_capture", H.SBD_STEP_CAPTURE, 4 * lc.CAPTURE_BEATS)
    wait_idle(script, tag, 4 * lc.CAPTURE_BEATS)
    script.at(script.cycle + SEQ_IDLE_LOOK)
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "later"))
    script.write(H.SBD_REG_SEQ_CTRL, 0)

    # Mode and chain are taken in the cycle of the start command and not two cycles later
    tag = "start"
    offset = lc.align_to_beat(script, SEQ_START_BEAT, (tag, "aligned"))
    script.write(H.SBD_REG_SEQ_CTRL, single_ctrl(SEQ_START_CHAIN))
    script.start_cycle = script.cycle + offset
    script.write(H.SBD_REG_SEQ_CMD, START)
    script.write(H.SBD_REG_SEQ_CTRL, continuous_ctrl(1 << SEQ_LATE_CHAIN)
                 | SEQ_LATE_CHAIN << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "after_write"))
    wait_step(script, tag, "capture", H.SBD_STEP_CAPTURE, 4 * lc.CAPTURE_BEATS)
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "in_capture"))
    wait_idle(script, tag, 4 * lc.CAPTURE_BEATS)
    script.at(script.cycle + SEQ_IDLE_LOOK)
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "later"))
    script.write(H.SBD_REG_SEQ_CTRL, 0)
    return script


def check_sequencer(script):
    def analyse(groups, check, folder):
        regs = groups["mask"]["regs"]
        first = chain_of(regs["first"])
        check("mask/first_in_mask", SEQ_FIRST_MASK >> first & 1, f"chain {first}")
        check("mask/written_in_capture", regs["written_in"] & STEP == H.SBD_STEP_CAPTURE
              and chain_of(regs["written_in"]) == first, f"SEQ_STATUS {regs['written_in']:08x}")
        # The waits on chain and step time out when another chain comes next
        check("mask/next_chain", chain_of(regs["next_select"]) == SEQ_NEXT,
              f"SEQ_STATUS {regs['next_select']:08x}")
        check("mask/kept_in_select", chain_of(regs["next_capture"]) == SEQ_NEXT,
              f"SEQ_STATUS {regs['next_capture']:08x} in capture")
        check("mask/last_chain", chain_of(regs["last_capture"]) == SEQ_LAST,
              f"SEQ_STATUS {regs['last_capture']:08x}")
        check("mask/single_chain", chain_of(regs["single_capture"]) == SEQ_SINGLE,
              f"SEQ_STATUS {regs['single_capture']:08x}")
        check("mask/idle_after_single", regs["later"] & (BUSY | STEP) == 0,
              f"SEQ_STATUS {regs['later']:08x} {SEQ_IDLE_LOOK} cycles after idle")

        regs = groups["start"]["regs"]
        for name in ("after_write", "in_capture"):
            check(f"start/{name}_chain", regs[name] & BUSY
                  and chain_of(regs[name]) == SEQ_START_CHAIN, f"SEQ_STATUS {regs[name]:08x}")
        check("start/single_ends_idle", regs["later"] & (BUSY | STEP) == 0,
              f"SEQ_STATUS {regs['later']:08x} {SEQ_IDLE_LOOK} cycles after idle")
    return analyse


# Capture: tries, hold-off, SETTLE in select, LOW_POWER and CLIP_MAX

CAPTURE_CHAIN = 0
TRIES_HOLDOFF = 512
# Hold-offs of the three tries: at the start, written in the first try, written in the first hold-off
HOLDOFFS = (1000, 2500, 5000)
HOLDOFF_SLACK = 300
# A try is select, the capture and a few cycles, so these land in the first try or hold-off
IN_FIRST_TRY = 1000
IN_FIRST_HOLDOFF = 3100
SETTLE_RUNS = (("settle_before", 1, 300, None), ("settle_after", 2, 300, 1200),
               ("settle_long", 1, 1200, None))
RAIL_AT = 1300
RAIL_CYCLES = 6
RAIL_EVERY = 4000
CLIP_HOLDOFF = 1000
POWER_IN_TRY = 1500
# One try each, CLIP_MAX raised from 17 to 18 this many cycles from the first rail
# sample at the receiver: after the burst (the try stays discarded) and before it
CLIP_MARGIN = 64
CLIP_RAISES = (("clip_after", 9, RAIL_CYCLES + CLIP_MARGIN, 1),
               ("clip_before", 10, -CLIP_MARGIN, 0))
CLIP_RAIL_FROM = 200


def aligned_start(script, tag, beat):
    """Start at a known cycle, returned, so that later script cycles are exact."""
    offset = lc.align_to_beat(script, beat, (tag, "aligned"), 4 * loop.PERIOD)
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)
    for addr in li.DISCARDS.values():
        script.write(addr, 0)
    script.write(H.SBD_REG_SEQ_CTRL, single_ctrl(CAPTURE_CHAIN))
    start = script.cycle + offset
    script.write(H.SBD_REG_SEQ_CMD, START)
    return start, offset


def capture_script():
    script = loop.Script()
    lr.configure(script)
    script.write(H.SBD_REG_SETTLE, QUICK_SETTLE)
    script.write(H.SBD_REG_IRQ_ENABLE, H.SBD_IRQ_SKIPPED)
    script.starts = {}

    # Tries read at the start of the capture: one at the start, two written in select, four in the hold-off
    tag = "tries"
    script.write(H.SBD_REG_LOW_POWER, MAX32)
    script.write(H.SBD_REG_RETRY, retry_word(1, TRIES_HOLDOFF))
    start, offset = aligned_start(script, tag, loop.PERIOD)
    script.starts[tag] = start
    script.write(H.SBD_REG_RETRY, retry_word(2, TRIES_HOLDOFF))
    trace(script, "tries_a", IN_FIRST_HOLDOFF - 4, (H.SBD_REG_SEQ_STATUS, H.SBD_REG_DISCARD_LOWPWR))
    script.late_write = script.cycle + offset
    script.write(H.SBD_REG_RETRY, retry_word(4, TRIES_HOLDOFF))
    trace(script, "tries_b", 2 * lc.CAPTURE_BEATS + 2 * TRIES_HOLDOFF,
          (H.SBD_REG_SEQ_STATUS, H.SBD_REG_DISCARD_LOWPWR))
    wait_idle(script, tag)
    end_reads(script, tag)

    # Hold-off read at the start of each hold-off
    tag = "holdoff"
    script.write(H.SBD_REG_RETRY, retry_word(3, HOLDOFFS[0]))
    start, offset = aligned_start(script, tag, 2 * loop.PERIOD)
    script.starts[tag] = start
    trace(script, "holdoff_a", IN_FIRST_TRY - 2, (H.SBD_REG_DISCARD_LOWPWR,))
    script.holdoff_writes = [script.cycle + offset]
    script.write(H.SBD_REG_RETRY, retry_word(3, HOLDOFFS[1]))
    trace(script, "holdoff_b", IN_FIRST_HOLDOFF + 1200 - IN_FIRST_TRY - 2,
          (H.SBD_REG_DISCARD_LOWPWR,))
    script.holdoff_writes.append(script.cycle + offset)
    script.write(H.SBD_REG_RETRY, retry_word(3, HOLDOFFS[2]))
    trace(script, "holdoff_c", 2 * lc.CAPTURE_BEATS + sum(HOLDOFFS[1:]) + 2 * HOLDOFF_SLACK,
          (H.SBD_REG_DISCARD_LOWPWR,))
    wait_idle(script, tag)
    end_reads(script, tag)

    # SETTLE taken in the first cycle of select, m_obs_sel changing before every run
    script.write(H.SBD_REG_RETRY, retry_word(1, TRIES_HOLDOFF))
    for index, (tag, chain, before, after) in enumerate(SETTLE_RUNS):
        offset = lc.align_to_beat(script, (3 + index) * loop.PERIOD, (tag, "aligned"),
                                  4 * loop.PERIOD)
        script.write(H.SBD_REG_SEQ_CTRL, single_ctrl(chain))
        script.write(H.SBD_REG_SETTLE, before)
        script.starts[tag] = script.cycle + offset
        script.write(H.SBD_REG_SEQ_CMD, START)
        if after is not None:
            script.write(H.SBD_REG_SETTLE, after)
        trace(script, f"{tag}_trace", max(before, after or 0) + 400)
        wait_idle(script, tag)
        end_reads(script, tag)
    script.write(H.SBD_REG_SETTLE, QUICK_SETTLE)

    # LOW_POWER taken once at the end of a try
    tag = "power"
    script.write(H.SBD_REG_LOW_POWER, H.SBD_RST_LOW_POWER)
    script.write(H.SBD_REG_RETRY, retry_word(2, CLIP_HOLDOFF))
    start, offset = aligned_start(script, tag, 6 * loop.PERIOD)
    script.starts[tag] = start
    script.at(start + POWER_IN_TRY - offset)
    script.write(H.SBD_REG_LOW_POWER, MAX32)
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "raised_in"))
    script.read(H.SBD_REG_DISCARD_LOWPWR, label=(tag, "raised_count"))
    script.at(start + IN_FIRST_HOLDOFF - offset)
    script.write(H.SBD_REG_LOW_POWER, H.SBD_RST_LOW_POWER)
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "lowered_in"))
    script.read(H.SBD_REG_DISCARD_LOWPWR, label=(tag, "lowered_count"))
    wait_step(script, tag, "align", H.SBD_STEP_ALIGN, 4 * lc.CAPTURE_BEATS)
    script.write(H.SBD_REG_LOW_POWER, MAX32)
    script.write(H.SBD_REG_SEQ_CMD, STOP)
    wait_idle(script, tag)
    end_reads(script, tag)
    script.write(H.SBD_REG_LOW_POWER, H.SBD_RST_LOW_POWER)

    # CLIP_MAX taken at the beats of each try, with 18 rail samples in every try
    tag = "clip"
    script.write(H.SBD_REG_CLIP_MAX, 3 * RAIL_CYCLES)
    script.write(H.SBD_REG_RETRY, retry_word(3, CLIP_HOLDOFF))
    start, offset = aligned_start(script, tag, 7 * loop.PERIOD)
    script.starts[tag] = start
    script.write(H.SBD_REG_CLIP_MAX, 3 * RAIL_CYCLES - 1)
    script.at(start + IN_FIRST_HOLDOFF - offset)
    script.write(H.SBD_REG_CLIP_MAX, 3 * RAIL_CYCLES)
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "raised_in"))
    script.read(H.SBD_REG_DISCARD_CLIP, label=(tag, "raised_count"))
    wait_step(script, tag, "align", H.SBD_STEP_ALIGN, 4 * lc.CAPTURE_BEATS)
    script.write(H.SBD_REG_CLIP_MAX, 0)
    script.write(H.SBD_REG_SEQ_CMD, STOP)
    wait_idle(script, tag)
    end_reads(script, tag)

    # CLIP_MAX raised just after and just before the rail burst of a single try
    clip_start = start
    script.rails = {}
    for tag, period, from_rail, discards in CLIP_RAISES:
        script.write(H.SBD_REG_CLIP_MAX, 3 * RAIL_CYCLES - 1)
        script.write(H.SBD_REG_RETRY, retry_word(1, CLIP_HOLDOFF))
        start, offset = aligned_start(script, tag, period * loop.PERIOD)
        script.starts[tag] = start
        bursts = -(-(start + CLIP_RAIL_FROM - clip_start - RAIL_AT) // RAIL_EVERY)
        rail = clip_start + RAIL_AT + bursts * RAIL_EVERY
        script.rails[tag] = rail
        script.at(rail + from_rail - offset)
        script.write(H.SBD_REG_CLIP_MAX, 3 * RAIL_CYCLES)
        script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "raised_in"))
        script.read(H.SBD_REG_DISCARD_CLIP, label=(tag, "raised_count"))
        if not discards:
            wait_step(script, tag, "align", H.SBD_STEP_ALIGN, 4 * lc.CAPTURE_BEATS)
            script.write(H.SBD_REG_SEQ_CMD, STOP)
        wait_idle(script, tag)
        end_reads(script, tag)
    script.write(H.SBD_REG_CLIP_MAX, H.SBD_RST_CLIP_MAX)
    script.write(H.SBD_REG_RETRY, H.SBD_RST_RETRY)
    script.plusargs = [f"+orx_rail_start={clip_start + RAIL_AT}", f"+orx_rail_cycles={RAIL_CYCLES}",
                       f"+orx_rail_every={RAIL_EVERY}"]
    return script


def counter_steps(reads):
    """Cycles windows (last read before, first read after) of every counter increment."""
    return [(before, after) for (before, old), (after, new) in zip(reads, reads[1:]) if new != old]


def check_capture(script):
    def analyse(groups, check, folder):
        check_tries(script, groups, check, folder)
        check_holdoff(script, groups, check)
        check_settle(script, groups, check, folder)
        marks = (("power", "raised_in", "raised_count", 0), ("power", "lowered_in",
                                                             "lowered_count", 1),
                 ("clip", "raised_in", "raised_count", 1))
        for tag, step_name, count_name, count in marks:
            regs = groups[tag]["regs"]
            check(f"{tag}/{step_name}", regs[step_name] & STEP == H.SBD_STEP_CAPTURE
                  and regs[count_name] == count, f"SEQ_STATUS {regs[step_name]:08x}, "
                  f"{regs[count_name]} discards, want {count}")
        for tag, name in (("power", "lowpwr"), ("clip", "clip")):
            regs = groups[tag]["regs"]
            check(f"{tag}/reached_align", regs["align"] & STEP == H.SBD_STEP_ALIGN,
                  f"SEQ_STATUS {regs['align']:08x}")
            li.check_discards(check, tag, regs, {name: 1})
            got = bits(regs)
            check(f"{tag}/no_event", got == 0, li.names(got))
        check_clip_raises(script, groups, check)
    return analyse


def check_clip_raises(script, groups, check):
    for tag, period, from_rail, discards in CLIP_RAISES:
        regs = groups[tag]["regs"]
        rail = script.rails[tag] - script.starts[tag]
        # The burst must lie inside the try, which is select, the quiet wait and the capture
        check(f"{tag}/rail_in_try", CLIP_RAIL_FROM <= rail
              and rail + RAIL_CYCLES + CLIP_MARGIN < lc.CAPTURE_BEATS,
              f"rail burst {rail} cycles after the start")
        check(f"{tag}/raised_in_try", regs["raised_in"] & STEP == H.SBD_STEP_CAPTURE
              and regs["raised_count"] == 0, f"SEQ_STATUS {regs['raised_in']:08x}, "
              f"{regs['raised_count']} clip discards when raised")
        li.check_discards(check, tag, regs, {"clip": 1} if discards else {})
        want = H.SBD_IRQ_SKIPPED if discards else 0
        check(f"{tag}/outcome", bits(regs) == want,
              f"got {li.names(bits(regs))}, want {li.names(want)} with CLIP_MAX raised "
              f"{from_rail:+d} cycles from the rail burst")
        if not discards:
            check(f"{tag}/reached_align", regs["align"] & STEP == H.SBD_STEP_ALIGN,
                  f"SEQ_STATUS {regs['align']:08x}")


def check_tries(script, groups, check, folder):
    regs = groups["tries"]["regs"]
    li.check_discards(check, "tries", regs, {"lowpwr": 2})
    check("tries/skipped", bits(regs) == H.SBD_IRQ_SKIPPED, li.names(bits(regs)))
    skip = (regs["status"] & H.SBD_SEQ_STATUS_SKIP_MASK) >> H.SBD_SEQ_STATUS_SKIP_SHIFT
    check("tries/skip_field", skip == 1 << CAPTURE_CHAIN, f"SEQ_STATUS[19:16] {skip:x}")

    # Status and counter read in turn, so each is seen every four cycles
    status, counts = [], []
    for part in ("tries_a", "tries_b"):
        status += traced(groups[part], 2, 0)
        counts += traced(groups[part], 2, 1)
    steps = counter_steps(counts)
    check("tries/two_increments", len(steps) == 2, f"counter steps {steps}")
    if len(steps) != 2:
        return
    check("tries/late_write_in_holdoff", steps[0][1] < script.late_write
          < steps[0][0] + TRIES_HOLDOFF, f"tries written in cycle {script.late_write}, "
          f"first discard between {steps[0]}")
    end = first_change(status, lambda value: value & STEP != H.SBD_STEP_CAPTURE
                       and not value & STEP == H.SBD_STEP_SELECT)
    after = [value for cycle, value in status if end and cycle == end[1]]
    check("tries/ends_in_step_0", after and after[0] & STEP == H.SBD_STEP_IDLE,
          f"SEQ_STATUS {after[0]:08x} after the capture" if after else "end not seen")
    rises = irq_rises(folder, script.starts["tries"])
    rise = rises[0] if rises else None
    judge_visible(check, "tries/skipped_after_try", end, rise, "capture left")
    judge_visible(check, "tries/last_discard_with_skip", steps[1], rise, "last discard counted")
    print(f"  info tries: discards counted between cycles {steps[0]} and {steps[1]}, "
          f"capture left between {end}, SKIPPED irq in cycle {rise}")


def check_holdoff(script, groups, check):
    regs = groups["holdoff"]["regs"]
    li.check_discards(check, "holdoff", regs, {"lowpwr": 3})
    counts = []
    for part in ("holdoff_a", "holdoff_b", "holdoff_c"):
        counts += traced(groups[part])
    steps = counter_steps(counts)
    check("holdoff/three_increments", len(steps) == 3, f"counter steps {steps}")
    if len(steps) != 3:
        return
    first, second = script.holdoff_writes
    check("holdoff/writes_placed", first < steps[0][0] and steps[0][1] < second
          < steps[0][0] + HOLDOFFS[1], f"written in cycles {first} and {second}, "
          f"first discard between {steps[0]}")
    # Each interval is a hold-off, the quiet wait and a try
    rest = [steps[k + 1][1] - steps[k][1] - HOLDOFFS[k + 1] for k in range(2)]
    check("holdoff/per_holdoff", abs(rest[0] - rest[1]) <= 4
          and lc.CAPTURE_BEATS <= min(rest) <= lc.CAPTURE_BEATS + HOLDOFF_SLACK,
          f"intervals less hold-offs {HOLDOFFS[1:]}: {rest}")


def check_settle(script, groups, check, folder):
    sel = []
    with open(f"{folder}/obs_sel.txt") as handle:
        sel = [tuple(int(field) for field in line.split()) for line in handle if line.strip()]
    lengths = {}
    for tag, chain, before, after in SETTLE_RUNS:
        start = script.starts[tag]
        changes = [cycle for cycle, value in sel if cycle > start and value == chain]
        reads = traced(groups[f"{tag}_trace"])
        capture = first_change(reads, lambda value: value & STEP == H.SBD_STEP_CAPTURE)
        if not changes or capture is None:
            check(f"{tag}/seen", False, f"m_obs_sel changes {changes[:2]}, capture {capture}")
            continue
        lengths[tag] = capture[1] - changes[0]
        print(f"  info {tag}: start written in cycle {start}, m_obs_sel {chain} from cycle "
              f"{changes[0]}, capture from cycle {capture[0] + 1} to {capture[1]}")
    if len(lengths) != len(SETTLE_RUNS):
        return
    short, after, long = (lengths[tag] for tag, *_ in SETTLE_RUNS)
    check("settle/not_after_first_cycle", abs(after - short) <= 2,
          f"select {after} cycles with SETTLE rewritten two cycles after the start, "
          f"{short} without")
    want = SETTLE_RUNS[2][2] - SETTLE_RUNS[0][2]
    check("settle/before_start", abs(long - short - want) <= 2,
          f"select {long} and {short} cycles, SETTLE {SETTLE_RUNS[2][2]} and {SETTLE_RUNS[0][2]}")



# Align: ALIGN_RATIO, the lane rotation and the timing of ALIGN_FAIL

ALIGN_CHAIN = 1
ALIGN_SEED = 91
ALIGN_RATIO_MAX = 0xFF
ALIGN_TRACE = 16000
ROTATIONS = (5, 9)


def align_script():
    chain = ALIGN_CHAIN
    script = loop.Script()
    lr.configure(script)
    lr.prepare_chain(script, chain, lc.coefficients(lc.RESET_TAPS, ALIGN_SEED))
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)
    script.write(H.SBD_REG_IRQ_ENABLE, H.SBD_IRQ_ALIGN_FAIL)

    # Ratio raised in capture fails the delay search of the same iteration
    tag = "before"
    script.write(H.SBD_REG_SEQ_CTRL, single_ctrl(chain))
    script.write(H.SBD_REG_SEQ_CMD, START)
    wait_step(script, tag, "capture", H.SBD_STEP_CAPTURE)
    script.write(H.SBD_REG_ALIGN_RATIO, ALIGN_RATIO_MAX)
    wait_step(script, tag, "align", H.SBD_STEP_ALIGN, 4 * lc.CAPTURE_BEATS)
    trace(script, "before_trace", ALIGN_TRACE)
    wait_idle(script, tag)
    end_reads(script, tag)
    script.write(H.SBD_REG_ALIGN_RATIO, lc.ALIGN_RATIO)

    # Ratio raised in correlate is too late, and the rotation changes mid-pass corrupt nothing
    tag = "after"
    script.write(H.SBD_REG_SEQ_CTRL, single_ctrl(chain))
    script.write(H.SBD_REG_SEQ_CMD, START)
    wait_step(script, tag, "align", H.SBD_STEP_ALIGN)
    script.write(H.SBD_REG_SEQ_CTRL, single_ctrl(chain) | ROTATIONS[0] << H.SBD_SEQ_CTRL_ROT_SHIFT)
    wait_step(script, tag, "correlate", H.SBD_STEP_CORRELATE)
    script.write(H.SBD_REG_ALIGN_RATIO, ALIGN_RATIO_MAX)
    script.write(H.SBD_REG_SEQ_CTRL, single_ctrl(chain) | ROTATIONS[1] << H.SBD_SEQ_CTRL_ROT_SHIFT)
    script.write(H.SBD_REG_SEQ_CMD, STOP)
    wait_idle(script, tag)
    end_reads(script, tag)
    script.write(H.SBD_REG_ALIGN_RATIO, lc.ALIGN_RATIO)
    for name, addr in lc.ALIGN_REGS.items():
        script.read(addr, label=(tag, name))
    lc.read_results(script, tag, chain)
    return script


def check_align(script):
    def analyse(groups, check, folder):
        regs = groups["before"]["regs"]
        check("before/align_fail", bits(regs) == H.SBD_IRQ_ALIGN_FAIL, li.names(bits(regs)))
        li.check_discards(check, "before", regs, {})
        check("before/iter_cycles", regs["iter_cycles"] == 0, f"ITER_CYCLES {regs['iter_cycles']}")
        reads = traced(groups["before_trace"])
        end = first_change(reads, lambda value: value & STEP != H.SBD_STEP_ALIGN)
        after = [value for cycle, value in reads if end and cycle == end[1]]
        check("before/step_0_after_align", after and after[0] & STEP == H.SBD_STEP_IDLE,
              f"SEQ_STATUS {after[0]:08x} after align" if after else "end of align not seen")
        rises = irq_rises(folder, groups["before"]["cycles"]["align"])
        judge_visible(check, "before/align_fail_timing", end, rises[0] if rises else None,
                      "align left")

        group = groups["after"]
        regs = group["regs"]
        check("after/no_event", bits(regs) == 0, li.names(bits(regs)))
        m = lc.model_capture(group, lc.RESET_TAPS)
        lc.check_alignment(check, "after", m)
        lc.check_accumulators(check, "after", m)
    return analyse


# Solve: LOADING, REFINE, REFINE_THRESHOLD and the timing of PIVOT_FAIL

PIVOT_CHAIN = li.PIVOT_CHAIN
SOLVE_CHAIN = 0
SOLVE_SEED = 92
PIVOT_SEED = 93
PIVOT_TRACE = 16000
LOADING_HIGH = 200
# (tag, LOADING and REFINE at the start, written in correlate, written at the start of solve,
# REFINE_THRESHOLD at the start and written in correlate)
SOLVE_RUNS = (("plain", (2, 0), None, None, (0, None)),
              ("correlate", (2, 0), (LOADING_HIGH, 3), None, (0, None)),
              ("solve", (LOADING_HIGH, 3), None, (2, 6), (0, None)),
              ("threshold", (2, 6), None, None, (0, MAX32)))
# REFINE lowered to 1 in the middle of solve, after the second step and before the sixth,
# ends the refinement with the step in progress or the next one
WRAP_START, WRAP_VALUE, WRAP_AT = 6, 1, 10000
# Extra cycles of the first refinement step, and of an exit by REFINE_THRESHOLD
# over the same number of steps by REFINE (adaptation description, section Refinement)
FIRST_STEP_EXTRA = 620
EXIT_EXTRA = 1280


def solve_stimulus(chain):
    return li.pivot_stimulus(chain)


def solve_script():
    script = loop.Script()
    lr.configure(script)
    lr.prepare_chain(script, PIVOT_CHAIN, lc.coefficients(lc.RESET_TAPS, PIVOT_SEED))
    lc.write_coefficients(script, SOLVE_CHAIN, lc.coefficients(lc.RESET_TAPS, SOLVE_SEED))
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)
    script.write(H.SBD_REG_IRQ_ENABLE, H.SBD_IRQ_PIVOT_FAIL)

    # Pivot failure of the low-level chain, traced from the start of solve
    tag = "pivot"
    script.write(H.SBD_REG_LOW_POWER, 0)
    script.write(H.SBD_REG_SEQ_CTRL, single_ctrl(PIVOT_CHAIN))
    script.write(H.SBD_REG_SEQ_CMD, START)
    wait_step(script, tag, "solve", H.SBD_STEP_SOLVE)
    trace(script, "pivot_trace", PIVOT_TRACE)
    wait_idle(script, tag)
    end_reads(script, tag)
    script.write(H.SBD_REG_LOW_POWER, H.SBD_RST_LOW_POWER)

    # Each run stops in generate, so solve lasts from its wait to the next one
    for tag, start, in_correlate, in_solve, threshold in SOLVE_RUNS:
        script.write(H.SBD_REG_LOADING, start[0])
        script.write(H.SBD_REG_REFINE, start[1])
        script.write(H.SBD_REG_REFINE_THRESHOLD, threshold[0])
        script.write(H.SBD_REG_SEQ_CTRL, single_ctrl(SOLVE_CHAIN))
        script.write(H.SBD_REG_SEQ_CMD, START)
        wait_step(script, tag, "correlate", H.SBD_STEP_CORRELATE)
        if in_correlate:
            script.write(H.SBD_REG_LOADING, in_correlate[0])
            script.write(H.SBD_REG_REFINE, in_correlate[1])
        if threshold[1] is not None:
            script.write(H.SBD_REG_REFINE_THRESHOLD, threshold[1])
        wait_step(script, tag, "solve", H.SBD_STEP_SOLVE)
        if in_solve:
            script.write(H.SBD_REG_LOADING, in_solve[0])
            script.write(H.SBD_REG_REFINE, in_solve[1])
        wait_step(script, tag, "generate", H.SBD_STEP_GENERATE)
        script.write(H.SBD_REG_SEQ_CMD, STOP)
        wait_idle(script, tag)
        end_reads(script, tag)
        script.read(H.SBD_REG_UNREFINED_ERR, label=(tag, "unrefined"))
        if tag in ("correlate", "solve"):
            lc.read_memory(script, SOLVE_CHAIN, H.SBD_MEM_ACC, 6 * lc.ACC_ITEMS, tag)
            lc.read_memory(script, SOLVE_CHAIN, H.SBD_MEM_SOLUTION, 2 * lc.SOLUTION_ITEMS, tag)

    # REFINE lowered below the steps already done
    tag = "wrap"
    script.write(H.SBD_REG_LOADING, 2)
    script.write(H.SBD_REG_REFINE, WRAP_START)
    script.write(H.SBD_REG_REFINE_THRESHOLD, 0)
    script.write(H.SBD_REG_SEQ_CTRL, single_ctrl(SOLVE_CHAIN))
    script.write(H.SBD_REG_SEQ_CMD, START)
    wait_step(script, tag, "solve", H.SBD_STEP_SOLVE)
    script.at(script.cycle + WRAP_AT)
    script.write(H.SBD_REG_REFINE, WRAP_VALUE)
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "after_write"))
    wait_step(script, tag, "generate", H.SBD_STEP_GENERATE)
    script.write(H.SBD_REG_SEQ_CMD, STOP)
    wait_idle(script, tag)
    end_reads(script, tag)
    script.write(H.SBD_REG_REFINE, H.SBD_RST_REFINE)
    script.write(H.SBD_REG_LOADING, H.SBD_RST_LOADING)
    return script


def first_solution(group):
    data = lc.join_words(group["words"][H.SBD_MEM_SOLUTION], 2)
    entries = [(lc.signed(item, 28), lc.signed(item >> 28, 28), (item >> 56) & 63)
               for item in data]
    return np.array([lc.solution_value(entry) for entry in entries[lc.am.COLUMNS:]])


def accumulated(group):
    acc = lc.join_words(group["words"][H.SBD_MEM_ACC], 6)
    acc = [(lc.signed(value, 96), lc.signed(value >> 96, 96)) for value in acc]
    A = np.zeros((lc.am.COLUMNS, lc.am.COLUMNS), complex)
    address = 0
    for row in range(lc.am.COLUMNS):
        for column in range(row, lc.am.COLUMNS):
            A[row, column] = complex(*acc[address])
            A[column, row] = np.conj(A[row, column])
            address += 1
    b = np.array([complex(*acc[lc.ADDR_B + k]) for k in range(lc.am.COLUMNS)])
    return A, b


def check_solve(script):
    def analyse(groups, check, folder):
        regs = groups["pivot"]["regs"]
        check("pivot/pivot_fail", bits(regs) == H.SBD_IRQ_PIVOT_FAIL, li.names(bits(regs)))
        reads = traced(groups["pivot_trace"])
        end = first_change(reads, lambda value: value & STEP != H.SBD_STEP_SOLVE)
        after = [value for cycle, value in reads if end and cycle == end[1]]
        check("pivot/step_0_after_solve", after and after[0] & STEP == H.SBD_STEP_IDLE,
              f"SEQ_STATUS {after[0]:08x} after solve" if after else "end of solve not seen")
        rises = irq_rises(folder, groups["pivot"]["cycles"]["solve"])
        judge_visible(check, "pivot/pivot_fail_timing", end, rises[0] if rises else None,
                      "solve left")

        lengths = {}
        for tag, *_ in SOLVE_RUNS:
            regs = groups[tag]
            bits_seen = bits(regs["regs"])
            check(f"{tag}/no_event", bits_seen == 0, li.names(bits_seen))
            cycles = regs["cycles"]
            lengths[tag] = cycles["generate"] - cycles["solve"]
            print(f"  info {tag}: solve about {lengths[tag]} cycles, UNREFINED_ERR "
                  f"{regs['regs']['unrefined']}")

        # Refinement steps from the length of solve, one poll either side. The first
        # step also sets up the residual, which we allow up to half a step for.
        plain, three, six = lengths["plain"], lengths["correlate"], lengths["solve"]
        step = (six - three) / 3
        check("refine/correlate_and_solve_writes", step > 4 * POLL
              and 3 * step - 2 * POLL <= three - plain <= 3.5 * step + 2 * POLL,
              f"solve {plain}, {three} and {six} cycles for 0, 3 and 6 steps, "
              f"{step:.0f} cycles a step")
        check("refine/first_step_extra", abs(three - plain - 3 * step - FIRST_STEP_EXTRA)
              <= 2 * POLL, f"first step {three - plain - 2 * step:.0f} cycles, "
              f"{step:.0f} a step")

        # An exit is tested after the substitutions of the new residual, never partway
        steps = (lengths["threshold"] - plain - FIRST_STEP_EXTRA - EXIT_EXTRA) / step \
            if step > 0 else -1
        whole = round(steps)
        check("refine/threshold_exits_early", 1 <= whole < 6
              and abs(steps - whole) * step <= 2 * POLL,
              f"{steps:.3f} steps with REFINE_THRESHOLD written in correlate, counting "
              f"{FIRST_STEP_EXTRA} for the first and {EXIT_EXTRA} for the exit")

        group = groups["wrap"]
        check("wrap/no_event", bits(group["regs"]) == 0, li.names(bits(group["regs"])))
        check("wrap/written_in_solve", group["regs"]["after_write"] & STEP == H.SBD_STEP_SOLVE,
              f"SEQ_STATUS {group['regs']['after_write']:08x}")
        length = group["cycles"]["generate"] - group["cycles"]["solve"]
        steps = (length - plain - FIRST_STEP_EXTRA) / step if step > 0 else -1
        # Steps whole at the write, from the first step's extra length; the step in
        # progress may read REFINE before or after the write, so it or the next is last
        into = WRAP_AT - plain - FIRST_STEP_EXTRA
        done = max(0, int(into // step)) if step > 0 else -1
        check("wrap/steps", any(abs(steps - last) < 0.5 for last in (done + 1, done + 2))
              and done + 2 < WRAP_START,
              f"solve {length} cycles, {steps:.3f} steps with REFINE {WRAP_VALUE} written "
              f"{WRAP_AT} cycles into solve over {WRAP_START}, {done} steps done by then")

        # The first solution follows the loading read at the start of solve
        for tag, loading, other in (("correlate", LOADING_HIGH, 2), ("solve", LOADING_HIGH, 2)):
            A, b = accumulated(groups[tag])
            x0 = first_solution(groups[tag])
            errors = {value: np.linalg.norm(x0 - lc.am.solve_reference(A, b, value))
                      / np.linalg.norm(lc.am.solve_reference(A, b, value))
                      for value in (loading, other)}
            scale = lc.am.diagonal_scale(A)
            scaled = scale[:, None] * A * scale[None, :]
            kappa = np.linalg.cond(scaled + loading * 2.0 ** -15 * np.eye(lc.am.COLUMNS))
            check(f"{tag}/loading", errors[loading] <= kappa * 2 ** -15
                  and errors[loading] * 4 < errors[other],
                  f"x0 against LOADING {loading}: {errors[loading]:.3g}, against {other}: "
                  f"{errors[other]:.3g}, limit {kappa * 2 ** -15:.3g}")
    return analyse


# Commit and decide: COMMIT_LEAD, SETTLE after the swap, ITER_DONE and ROLLBACK

COMMIT_CHAIN = 3
COMMIT_SEED = 94
LEADS = (100, 40, 250)
# SETTLE written in verify before, at the start of commit before the pending flag
# clears, and after it clears; the middle one is used
SETTLES = (600, 900, 300)
COMMIT_SETTLE = SETTLES[1]
SETTLE_LATE_AT = 120
COMMIT_TRACE = 1400
DECIDE_TRACE = 600
# Cycles between the wait that sees a step and a swap or a step change, beyond the setting
LATENCY = 48


def commit_script():
    chain = COMMIT_CHAIN
    status = H.SBD_CHAIN_REG(chain, H.SBD_REG_ACT_STATUS)
    script = loop.Script()
    lr.configure(script)
    lr.prepare_chain(script, chain, lc.coefficients(lc.RESET_TAPS, COMMIT_SEED))
    script.write(H.SBD_REG_COMMIT_LEAD, LEADS[0])
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)
    script.write(H.SBD_REG_IRQ_ENABLE, H.SBD_IRQ_ITER_DONE | H.SBD_IRQ_ROLLBACK)
    tag = "commit"
    script.read(status, label=(tag, "before"))
    script.write(H.SBD_REG_SEQ_CTRL, single_ctrl(chain))
    script.write(H.SBD_REG_SEQ_CMD, START)

    # Lead written in verify before is used by the swap of commit
    wait_step(script, tag, "verify_before", H.SBD_STEP_VERIFY_BEFORE)
    script.write(H.SBD_REG_COMMIT_LEAD, LEADS[1])
    script.write(H.SBD_REG_SETTLE, SETTLES[0])

    # Settle written before the pending flag of the swap clears is used, and the one
    # written after it is not. Lead written after the request is used by the swap back.
    wait_step(script, tag, "commit", H.SBD_STEP_COMMIT)
    script.write(H.SBD_REG_SETTLE, SETTLES[1])
    script.write(H.SBD_REG_COMMIT_LEAD, LEADS[2])
    script.write(H.SBD_REG_LOW_POWER, MAX32)
    trace(script, "commit_trace", SETTLE_LATE_AT, (H.SBD_REG_SEQ_STATUS, status))
    script.write(H.SBD_REG_SETTLE, SETTLES[2])
    trace(script, "commit_trace_b", COMMIT_TRACE - SETTLE_LATE_AT,
          (H.SBD_REG_SEQ_STATUS, status))
    wait_step(script, tag, "decide", H.SBD_STEP_DECIDE)
    trace(script, "decide_trace", DECIDE_TRACE)
    wait_idle(script, tag)
    end_reads(script, tag)
    script.read(status, label=(tag, "after"))
    for name, value in (("LOW_POWER", H.SBD_RST_LOW_POWER), ("COMMIT_LEAD", H.SBD_RST_COMMIT_LEAD),
                        ("SETTLE", H.SBD_RST_SETTLE)):
        script.write(getattr(H, "SBD_REG_" + name), value)
    lc.read_memory(script, chain, H.SBD_MEM_COEF, 2 * lc.am.COLUMNS, tag)
    return script


def check_commit(script):
    def analyse(groups, check, folder):
        group = groups["commit"]
        regs, cycles = group["regs"], group["cycles"]
        want = H.SBD_IRQ_ITER_DONE | H.SBD_IRQ_ROLLBACK | H.SBD_IRQ_SKIPPED
        check("commit/bits", bits(regs) == want, f"got {li.names(bits(regs))}")
        li.check_discards(check, "commit", regs, {"lowpwr": lo.TRIES})
        check("commit/iter_cycles", 0 < regs["iter_cycles"] <= lc.ITER_BUDGET,
              f"ITER_CYCLES {regs['iter_cycles']}")
        bank = H.SBD_ACT_STATUS_BANK
        check("commit/bank_restored", regs["after"] & (bank | H.SBD_ACT_STATUS_PENDING)
              == regs["before"] & bank, f"ACT_STATUS {regs['before']:x} then {regs['after']:x}")
        lc.check_coefficients(check, "commit/coefficients", group["words"][H.SBD_MEM_COEF],
                              lc.coefficients(lc.RESET_TAPS, COMMIT_SEED))

        # Swap of commit, then verify after once SETTLE has passed
        seen = cycles["commit"] - 1
        steps, banks = [], []
        for part in ("commit_trace", "commit_trace_b"):
            steps += traced(groups[part], 2, 0)
            banks += traced(groups[part], 2, 1)
        pending = H.SBD_ACT_STATUS_PENDING
        first_bank = traced(groups["commit_trace"], 2, 1)[0]
        last_bank = traced(groups["commit_trace"], 2, 1)[-1]
        late_write = traced(groups["commit_trace_b"], 2, 0)[0][0] - 1
        check("commit/settle_write_before_clear", first_bank[1] & pending,
              f"ACT_STATUS {first_bank[1]:x} in cycle {first_bank[0]}, after the SETTLE write")
        check("commit/settle_write_after_clear", not last_bank[1] & pending
              and (last_bank[1] ^ regs["before"]) & bank,
              f"ACT_STATUS {last_bank[1]:x} in cycle {last_bank[0]}, SETTLE written at "
              f"{late_write}")
        clear = first_change(banks, lambda value: not value & pending
                             and (value ^ regs["before"]) & bank)
        print(f"  info commit: pending clear between cycles {clear}, SETTLE {SETTLES[2]} "
              f"written at {late_write}")
        swap = first_change(banks, lambda value: (value ^ regs["before"]) & bank)
        verify = first_change(steps, lambda value: value & STEP == H.SBD_STEP_VERIFY_AFTER)
        if swap is None or verify is None:
            check("commit/seen", False, f"swap {swap}, verify after {verify}")
        else:
            # The wait polls every POLL cycles, so it sees commit up to POLL cycles
            # after the request
            delay = swap[1] - seen
            check("commit/lead_from_verify_before", LEADS[1] <= delay + 2 + POLL
                  and delay <= LEADS[1] + POLL + LATENCY,
                  f"bank changed by {delay} cycles after commit was seen, leads {LEADS}")
            settle = verify[1] - swap[0]
            check("commit/settle_at_pending_clear", COMMIT_SETTLE <= settle + 4
                  and settle <= COMMIT_SETTLE + LATENCY,
                  f"verify after {settle} cycles after the swap, SETTLE {SETTLES} written in "
                  f"verify before, before and after the pending flag cleared")

        # Swap back of decide, then the end of the iteration with ITER_DONE and ROLLBACK
        reads = traced(groups["decide_trace"])
        end = first_change(reads, lambda value: not value & BUSY)
        if end is None:
            check("decide/end_seen", False, "busy did not fall in the trace")
            return
        length = end[1] - (cycles["decide"] - 1)
        check("decide/lead_from_commit", LEADS[2] <= length + 2
              and length <= LEADS[2] + POLL + LATENCY,
              f"decide left {length} cycles after it was seen, leads {LEADS}")
        rises = irq_rises(folder, cycles["decide"])
        judge_visible(check, "decide/done_rollback_timing", end, rises[0] if rises else None,
                      "busy clear")
    return analyse


# Decide: VERIFY_MARGIN written in verify after

MARGIN_CHAIN = 0
MARGIN_SEED = 95
# A linear term on data tap 1 that the tables in use do not have. With the receiver
# noise at -20 dBFS the NumPy loop model puts E_new X_old / (E_old X_new) between
# 1.16 and 1.89 for any pair of verify windows, so a margin of 0 rolls back and one
# of 0xFFFF keeps the tables.
MARGIN_TERM = -2800
MARGIN_NOISE = "+orx_noise_dbfs=-20"
# (tag, margin at the start, margin written, step it is written in, cycles after the wait, rolled)
# A rollback leaves the tables as they were, so both rolling runs come before the one
# that keeps the new tables.
MARGIN_RUNS = (("to_zero", 0xFFFF, 0, H.SBD_STEP_VERIFY_AFTER, 0, True),
               ("decide_late", 0, 0xFFFF, H.SBD_STEP_DECIDE, 32, True),
               ("to_max", 0, 0xFFFF, H.SBD_STEP_VERIFY_AFTER, 0, False))


def margin_coefficients():
    old = lc.coefficients(lc.RESET_TAPS, MARGIN_SEED)
    new = old.copy()
    new[3] += MARGIN_TERM
    return old, new


def margin_script():
    chain = MARGIN_CHAIN
    old, new = margin_coefficients()
    script = loop.Script()
    lr.configure(script)
    script.write(H.SBD_CHAIN_REG(chain, H.SBD_REG_ACT_CTRL), H.SBD_ACT_CTRL_BYPASS)
    loop.load_both_banks(script, chain, *lc.chain_tables(old, lc.RESET_TAPS, 0))
    script.write(H.SBD_CHAIN_REG(chain, H.SBD_REG_ACT_CTRL), 0)
    lc.write_coefficients(script, chain, new)
    script.write(H.SBD_REG_MU, 0)
    script.write(H.SBD_REG_CLIP_MAX, 0xFFFF)
    # The receiver noise of this case alone moves |g_k|/X_k past the reset
    # STEADY_RHO, and the compare must decide, so the steadiness check is off
    script.write(H.SBD_REG_STEADY_RHO, 0)
    script.write(H.SBD_REG_IRQ_ENABLE, li.ENGINE)
    for tag, first, written, step, delay, rolled in MARGIN_RUNS:
        script.write(H.SBD_REG_IRQ_STATUS, MAX32)
        script.write(H.SBD_REG_VERIFY_MARGIN, first)
        script.write(H.SBD_REG_SEQ_CTRL, single_ctrl(chain))
        script.write(H.SBD_REG_SEQ_CMD, START)
        wait_step(script, tag, "written_in", step)
        script.at(script.cycle + delay)
        script.write(H.SBD_REG_VERIFY_MARGIN, written)
        script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "after_write"))
        wait_idle(script, tag)
        end_reads(script, tag)
        script.read(H.SBD_CHAIN_REG(chain, H.SBD_REG_ACT_STATUS), label=(tag, "act_status"))
    script.write(H.SBD_REG_VERIFY_MARGIN, H.SBD_RST_VERIFY_MARGIN)
    script.write(H.SBD_REG_MU, H.SBD_RST_MU)
    script.write(H.SBD_REG_CLIP_MAX, H.SBD_RST_CLIP_MAX)
    script.write(H.SBD_REG_STEADY_RHO, H.SBD_RST_STEADY_RHO)
    script.plusargs = [MARGIN_NOISE]
    return script


def check_margin(script):
    def analyse(groups, check, folder):
        for tag, first, written, step, delay, rolled in MARGIN_RUNS:
            regs, cycles = groups[tag]["regs"], groups[tag]["cycles"]
            # The wait reads the step no earlier than its first cycle, so the write
            # is at least delay + 2 cycles into it
            written_at = cycles["after_write"] - 2
            check(f"{tag}/write_placed", regs["after_write"] & STEP == step
                  and written_at - (cycles["written_in"] - 1) >= delay + 1,
                  f"SEQ_STATUS {regs['after_write']:08x} after the write in cycle {written_at}, "
                  f"step seen in cycle {cycles['written_in'] - 1}")
            want = H.SBD_IRQ_ITER_DONE | (H.SBD_IRQ_ROLLBACK if rolled else 0)
            check(f"{tag}/outcome", bits(regs) == want,
                  f"got {li.names(bits(regs))}, want {li.names(want)} with VERIFY_MARGIN "
                  f"{written:#x} written in step {step} over {first:#x}")
            li.check_discards(check, tag, regs, {})
    return analyse

CASES = {
    "settings_sequencer": (sequencer_script, check_sequencer),
    "settings_capture": (capture_script, check_capture),
    "settings_align": (align_script, check_align),
    "settings_solve": (solve_script, check_solve),
    "settings_commit": (commit_script, check_commit),
    "settings_margin": (margin_script, check_margin),
}


def run_case(binary, name):
    make_script, make_checker = CASES[name]
    script = make_script()
    checker = make_checker(script)

    def analyse(groups, check, folder):
        checker(groups, check, folder)

    stimulus = solve_stimulus if name == "settings_solve" else loop.stimulus
    # The receiver takes the first value of a plusarg, so a case that sets the noise skips the quiet one
    plusargs = getattr(script, "plusargs", [])
    if not any(arg.startswith("+orx_noise_dbfs=") for arg in plusargs):
        plusargs = lc.QUIET_RECEIVER + plusargs
    return lc.run_script(binary, name, script, analyse, stimulus, plusargs)


if __name__ == "__main__":
    sys.exit(lc.main(__doc__, CASES, run_case))
