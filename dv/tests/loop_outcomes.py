#!/usr/bin/env python3
"""Closed-loop cases for edge rules of the APB, engine access, commit and reset."""
import os
import sys

import numpy as np

import loop
import loop_cases as lc
import loop_control as lcon
import loop_irq as li
import loop_reset as lr
from cases_header import load_header
from loop_irq import chain_reg

sm = loop.sm
H = load_header()
MAX32 = 0xFFFFFFFF

# Beats on m_dac_data carry the name of the cycle 11 earlier (148 - 137)
NAME_TO_DAC = sm.DP_LAT - 137
TRIES = H.SBD_RST_RETRY & H.SBD_RETRY_TRIES_MASK
STATUS_IDLE_MASK = (H.SBD_SEQ_STATUS_BUSY | H.SBD_SEQ_STATUS_STOP | H.SBD_SEQ_STATUS_STEP_MASK
                    | H.SBD_SEQ_STATUS_SKIP_MASK)


def mem_addr(chain, memory, word=0):
    return chain << H.SBD_MEM_ADDR_CHAIN_SHIFT | memory << H.SBD_MEM_ADDR_MEM_SHIFT | word


def coefficient_words(seed):
    return lc.coefficient_words(lc.coefficients(lc.RESET_TAPS, seed))


def field(value, mask, shift=0):
    return (value & mask) >> shift


# Stop while idle

STOP_CHAIN = 1
STOP_SEED = 71
IDLE_GAP = 256
# Back-to-back reads from early in verify after, past the end of decide
END_READS = 8000


def stop_idle_script():
    script = loop.Script()
    lr.configure(script)
    lr.prepare_chain(script, STOP_CHAIN, lc.coefficients(lc.RESET_TAPS, STOP_SEED))
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)
    script.write(H.SBD_REG_IRQ_ENABLE, li.ENGINE)
    script.read(H.SBD_REG_SEQ_STATUS, MAX32, 0)

    # Accepted, and nothing moves, in the next cycles or later
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_STOP)
    script.read(H.SBD_REG_SEQ_STATUS, MAX32, 0)
    script.read(H.SBD_REG_IRQ_STATUS, li.ENGINE, 0)
    script.at(script.cycle + IDLE_GAP)
    script.read(H.SBD_REG_SEQ_STATUS, MAX32, 0)
    script.read(H.SBD_REG_IRQ_STATUS, li.ENGINE, 0)

    # The next start runs a whole iteration
    tag = "run"
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_SINGLE
                 | STOP_CHAIN << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
    script.read(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY | H.SBD_SEQ_STATUS_STOP,
                H.SBD_SEQ_STATUS_BUSY, label=(tag, "started"))
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_STEP_MASK, H.SBD_STEP_CORRELATE,
                lc.ITER_TIMEOUT, label=(tag, "correlate"))
    script.read(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_STOP, 0)

    # SEQ_STATUS read every other cycle across the end, against the irq log
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_STEP_MASK, H.SBD_STEP_VERIFY_AFTER,
                lc.ITER_TIMEOUT, label=(tag, "verify_after"))
    for index in range(END_READS):
        script.read(H.SBD_REG_SEQ_STATUS, label=("end", index))
    script.wait(H.SBD_REG_IRQ_STATUS, li.ENGINE, 0, lc.ITER_TIMEOUT, not_equal=True,
                label=(tag, "event"))
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, lc.IDLE_TIMEOUT,
                label=(tag, "idle"))
    for name, addr in (("irq", H.SBD_REG_IRQ_STATUS), ("status", H.SBD_REG_SEQ_STATUS),
                       ("iter_cycles", H.SBD_REG_ITER_CYCLES)):
        script.read(addr, label=(tag, name))
    for memory in (H.SBD_MEM_COEF, H.SBD_MEM_PREV, H.SBD_MEM_PENDING):
        lc.read_memory(script, STOP_CHAIN, memory, 2 * lc.am.COLUMNS, tag)
    return script


def irq_levels(folder):
    """irq level changes of the run, as (cycles, levels) in increasing cycle order."""
    with open(os.path.join(folder, "irq.txt")) as handle:
        rows = [line.split() for line in handle if line.strip()]
    return np.array([int(row[0]) for row in rows]), np.array([int(row[1]) for row in rows])


def irq_at(levels, cycle):
    """irq in the given cycle, numbered as the setup phases of the read log."""
    cycles, values = levels
    index = np.searchsorted(cycles, cycle, side="right") - 1
    return int(values[index]) if index >= 0 else 0


def check_end_timing(check, group, levels):
    """ITER_DONE and ROLLBACK are visible from the first cycle that reads busy clear."""
    # The log gives the access phase, and the value is that of the setup phase before it
    reads = sorted((group["cycles"][index] - 1, value) for index, value in group["regs"].items())
    busy = [(cycle, bool(value & H.SBD_SEQ_STATUS_BUSY)) for cycle, value in reads]
    falls = [later for (_, was), (later, now) in zip(busy, busy[1:]) if was and not now]
    check("end/busy_falls_once", len(falls) == 1 and not busy[-1][1],
          f"{len(falls)} falls in {len(busy)} reads")
    closing = [cycle for cycle, value in reads
               if value & (H.SBD_SEQ_STATUS_BUSY | H.SBD_SEQ_STATUS_STEP_MASK)
               == H.SBD_SEQ_STATUS_BUSY]
    check("end/one_closing_cycle", len(closing) <= 1 and all(cycle + 2 in falls
                                                             for cycle in closing),
          f"busy with step 0 read in cycles {closing[:4]}, busy falls by {falls[:1]}")
    wrong = [cycle for cycle, on in busy if irq_at(levels, cycle) == on]
    check("end/irq_with_busy_clear", not wrong,
          f"{len(wrong)} reads where irq does not equal busy clear, first at "
          f"{wrong[0] if wrong else '-'}, busy falls by {falls[0] if falls else '-'}")


def check_stop_idle(script):
    def analyse(groups, check, windows):
        check_end_timing(check, groups["end"], irq_levels(script.folder))
        check_stop_run(groups, check)
    return analyse


def check_stop_run(groups, check):
    group = groups["run"]
    regs = group["regs"]
    bits = regs["irq"] & li.ENGINE
    failures = H.SBD_IRQ_SKIPPED | H.SBD_IRQ_PIVOT_FAIL | H.SBD_IRQ_ALIGN_FAIL
    check("run/iter_done", bits & H.SBD_IRQ_ITER_DONE and not bits & failures, li.names(bits))
    check("run/idle", regs["status"] & STATUS_IDLE_MASK == 0, f"SEQ_STATUS {regs['status']:08x}")
    check("run/iter_cycles", 0 < regs["iter_cycles"] <= lc.ITER_BUDGET,
          f"ITER_CYCLES {regs['iter_cycles']}")

    # Kept or rolled back, the current coefficients are one of the two sets
    words = group["words"]
    old = coefficient_words(STOP_SEED)
    if bits & H.SBD_IRQ_ROLLBACK:
        check("run/restored", words[H.SBD_MEM_COEF] == old, "rolled back")
    else:
        check("run/kept", words[H.SBD_MEM_COEF] == words[H.SBD_MEM_PENDING], "kept")
        changed = words[H.SBD_MEM_PENDING] != old
        check("run/updated", changed, "" if changed else "pending coefficients equal the old set")


# Memory ends

MEM_CHAIN = 1
NEXT_CHAIN = 2
MEM_SEEDS = {MEM_CHAIN: 72, NEXT_CHAIN: 73}
MEM_WORDS = {H.SBD_MEM_Z: 3 * lc.CAPTURE_BEATS, H.SBD_MEM_Y: 3 * lc.CAPTURE_BEATS,
             H.SBD_MEM_ACC: 6 * lc.ACC_ITEMS, H.SBD_MEM_COEF: 2 * lc.am.COLUMNS,
             H.SBD_MEM_PREV: 2 * lc.am.COLUMNS, H.SBD_MEM_PENDING: 2 * lc.am.COLUMNS,
             H.SBD_MEM_SOLUTION: 2 * lc.SOLUTION_ITEMS}
# Each has a low word below 2^15 so that a truncated index lands inside the memory
LARGE_WORDS = (0x8001, 0xFFFF)
LAST_COEF = 0x00012345
MARKER = 0x0BAD0000


def refused_access(script, chain, memory, word, write=False, marker=0):
    script.write(H.SBD_REG_MEM_ADDR, mem_addr(chain, memory, word))
    if write:
        script.write(H.SBD_REG_MEM_DATA, marker, err=True)
    else:
        script.read(H.SBD_REG_MEM_DATA, MAX32, 0, err=True)
    script.read(H.SBD_REG_MEM_ADDR, MAX32, mem_addr(chain, memory, word))


def mem_end_script():
    script = loop.Script()
    lr.configure(script)
    lr.prepare_chain(script, MEM_CHAIN, lc.coefficients(lc.RESET_TAPS, MEM_SEEDS[MEM_CHAIN]))
    lc.write_coefficients(script, NEXT_CHAIN, lc.coefficients(lc.RESET_TAPS,
                                                            MEM_SEEDS[NEXT_CHAIN]))

    # An iteration stopped in generate leaves every memory filled
    lc.run_iteration(script, "iteration", MEM_CHAIN, refine=0)

    # Last word taken and stepped past, then the end and large indices refused
    for memory, words in MEM_WORDS.items():
        script.write(H.SBD_REG_MEM_ADDR, mem_addr(MEM_CHAIN, memory, words - 1))
        if memory == H.SBD_MEM_COEF:
            script.read(H.SBD_REG_MEM_DATA, MAX32, coefficient_words(MEM_SEEDS[MEM_CHAIN])[-1])
        else:
            script.read(H.SBD_REG_MEM_DATA, label=("ends", memory, words - 1))
        script.read(H.SBD_REG_MEM_ADDR, MAX32, mem_addr(MEM_CHAIN, memory, words))
        script.read(H.SBD_REG_MEM_DATA, MAX32, 0, err=True)
        script.read(H.SBD_REG_MEM_ADDR, MAX32, mem_addr(MEM_CHAIN, memory, words))
        for word in LARGE_WORDS:
            refused_access(script, MEM_CHAIN, memory, word)

    # Writes of the current coefficients: the last word is taken, past it nothing changes
    words = MEM_WORDS[H.SBD_MEM_COEF]
    script.write(H.SBD_REG_MEM_ADDR, mem_addr(MEM_CHAIN, H.SBD_MEM_COEF, words - 1))
    script.write(H.SBD_REG_MEM_DATA, LAST_COEF)
    script.read(H.SBD_REG_MEM_ADDR, MAX32, mem_addr(MEM_CHAIN, H.SBD_MEM_COEF, words))
    script.write(H.SBD_REG_MEM_DATA, MARKER, err=True)
    script.read(H.SBD_REG_MEM_ADDR, MAX32, mem_addr(MEM_CHAIN, H.SBD_MEM_COEF, words))
    for index, word in enumerate((words + 1, 64, 2 * words) + LARGE_WORDS):
        refused_access(script, MEM_CHAIN, H.SBD_MEM_COEF, word, write=True,
                       marker=MARKER + index + 1)
    refused_access(script, MEM_CHAIN, H.SBD_MEM_COEF, words)

    # Both chains read back whole, the last word of the first one rewritten
    for chain, seed in MEM_SEEDS.items():
        expected = coefficient_words(seed)
        if chain == MEM_CHAIN:
            expected[-1] = LAST_COEF
        script.write(H.SBD_REG_MEM_ADDR, mem_addr(chain, H.SBD_MEM_COEF))
        for value in expected:
            script.read(H.SBD_REG_MEM_DATA, MAX32, value)
    script.read(H.SBD_REG_SEQ_STATUS, label=("ends", "status"))
    return script


def check_mem_end(groups, check, windows):
    # Every value and pslverr above is compared by the bench as it is read
    regs = groups["iteration"]["regs"]
    reached = regs["generate"]
    check("iteration/generate", reached & H.SBD_SEQ_STATUS_STEP_MASK == H.SBD_STEP_GENERATE,
          f"SEQ_STATUS {reached:08x}")
    bits = regs["irq"] & li.ENGINE & ~H.SBD_IRQ_ROLLBACK
    check("iteration/no_failure", bits == 0, li.names(bits))
    status = groups["ends"]["regs"]["status"]
    check("ends/idle", status & H.SBD_SEQ_STATUS_BUSY == 0, f"SEQ_STATUS {status:08x}")


# COMMIT_BEAT written while a commit is pending

SWAP_CHAIN = 1
SWAP_SEEDS = (74, 75)
FIRST_LANE = 2
SECOND_LANE = 1
FIRST_LEAD = 120
SECOND_AFTER_FIRST = 220
HALF_WINDOW = 24
SWAP_SETTLE = 16
ACT_LOADED = H.SBD_ACT_STATUS_LOADED0 | H.SBD_ACT_STATUS_LOADED1


def swap_tables(index):
    coef = lc.coefficients(lc.RESET_TAPS, SWAP_SEEDS[index])
    if index:
        coef[0] = 13500 - 900j
    return lc.chain_tables(coef, lc.RESET_TAPS, 0)


def swap_dump(script, tag, point):
    script.at(point + NAME_TO_DAC - HALF_WINDOW)
    script.dump(2 * HALF_WINDOW, 1 << SWAP_CHAIN, tag)


def commit_beat_script():
    """No wait runs before the swaps, so script cycles are beat counts and names."""
    script = loop.Script()
    status = chain_reg(SWAP_CHAIN, "ACT_STATUS")
    script.read(H.SBD_REG_ID, MAX32, H.SBD_BLOCK_ID)

    # First set active in bank 1 through a late commit, second set in bank 0, bypass off
    loop.load_tables(script, SWAP_CHAIN, *swap_tables(0))
    script.write(chain_reg(SWAP_CHAIN, "COMMIT_BEAT"), 0)
    script.write(chain_reg(SWAP_CHAIN, "COMMIT"), 0)
    script.at(script.cycle + SWAP_SETTLE)
    loop.load_tables(script, SWAP_CHAIN, *swap_tables(1))
    script.read(status, 0xF, H.SBD_ACT_STATUS_BANK | ACT_LOADED)
    script.write(chain_reg(SWAP_CHAIN, "ACT_CTRL"), 0)
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)

    # Commit at the first point, then the second point written while it is pending
    script.read(H.SBD_REG_BEAT_COUNT, MAX32, script.cycle - 1)
    first = script.cycle + 2 + FIRST_LEAD
    second = first + SECOND_AFTER_FIRST
    script.write(chain_reg(SWAP_CHAIN, "COMMIT_BEAT"), first)
    script.write(chain_reg(SWAP_CHAIN, "COMMIT"), FIRST_LANE)
    script.read(status, 0xF, H.SBD_ACT_STATUS_BANK | H.SBD_ACT_STATUS_PENDING | ACT_LOADED)
    script.write(chain_reg(SWAP_CHAIN, "COMMIT_BEAT"), second)
    script.read(chain_reg(SWAP_CHAIN, "COMMIT_BEAT"), MAX32, second)
    script.read(status, 0xF, H.SBD_ACT_STATUS_BANK | H.SBD_ACT_STATUS_PENDING | ACT_LOADED)
    swap_dump(script, "first", first)
    script.read(status, 0xF, ACT_LOADED)
    script.read(H.SBD_REG_IRQ_STATUS, H.SBD_IRQ_LATE_COMMIT(SWAP_CHAIN), 0)

    # A COMMIT alone now takes the second point
    if script.cycle + 1 >= second - 2 * HALF_WINDOW:
        raise ValueError("second point too close to its COMMIT write")
    script.write(chain_reg(SWAP_CHAIN, "COMMIT"), SECOND_LANE)
    script.read(status, 0xF, H.SBD_ACT_STATUS_PENDING | ACT_LOADED)
    swap_dump(script, "second", second)
    script.read(status, 0xF, H.SBD_ACT_STATUS_BANK | ACT_LOADED)
    script.read(H.SBD_REG_IRQ_STATUS, H.SBD_IRQ_LATE_COMMIT(SWAP_CHAIN), 0)
    script.points = {"first": (first, FIRST_LANE, 0, 1), "second": (second, SECOND_LANE, 1, 0)}
    return script


def check_swap(check, tag, window, point, lane, outputs):
    """DAC samples of the window against the old tables before the point and the new ones after."""
    if window is None or not window["complete"]:
        check(f"{tag}/dump", False, "dump window missing")
        return
    valid, dac, _ = window["chains"][SWAP_CHAIN]
    cycles = window["start"] + np.arange(len(dac))
    index = (cycles - sm.DP_LAT) % loop.PERIOD
    old, new = (output[index].reshape(-1, 2) for output in outputs)
    got = dac.reshape(-1, 2)
    names = np.repeat(cycles - NAME_TO_DAC, 3)
    lanes = np.tile(np.arange(3), len(cycles))
    later = (names > point) | ((names == point) & (lanes >= lane))
    want = np.where(later[:, None], new, old)

    # The two sets must differ next to the point, or a swap one sample off goes unseen
    differ = np.any(old != new, axis=1)
    at = int(np.argmax(later))
    check(f"{tag}/tables_differ", later.any() and at > 0 and differ[at - 1] and differ[at],
          f"{int(differ.sum())} of {len(differ)} samples differ between the sets")

    wrong = np.any(got != want, axis=1)
    seen = np.nonzero(differ & np.all(got == new, axis=1))[0]
    swapped = f"name {names[seen[0]]} lane {lanes[seen[0]]}" if len(seen) else "no sample"
    check(f"{tag}/swap_point", valid.all() and not wrong.any(),
          f"{int(wrong.sum())} samples differ, point name {point} lane {lane}, "
          f"first new-bank sample at {swapped} of the window from name {names[0]}")


def check_commit_beat(script):
    beats, _ = loop.stimulus(SWAP_CHAIN)
    outputs = [lc.periodic_actuator(beats, *swap_tables(index)) for index in (0, 1)]

    def analyse(groups, check, windows):
        for tag, (point, lane, old, new) in script.points.items():
            check_swap(check, tag, windows.get(tag), point, lane, (outputs[old], outputs[new]))
    return analyse


# APB setup phase in the last reset cycle

# A transfer in the first cycle after each reset, the power-on reset first
SETUP_TRANSFERS = (
    (3, "W", H.SBD_REG_MU, 0x1234),
    (3, "W", chain_reg(2, "CFR_THR1"), 0x1357),
    (1, "W", H.SBD_REG_IRQ_ENABLE, 0x000F0F00),
    (2, "W", H.SBD_REG_TBL_SLOPE, 0x00400FC0),
    (4, "W", chain_reg(3, "COMMIT_BEAT"), 0xCAFE0042),
    (2, "R", H.SBD_REG_ID, H.SBD_BLOCK_ID),
    (2, "R", H.SBD_REG_BEAT_COUNT, 0),
)
RESET_GAP = 40


def setup_reset_script():
    script = loop.Script()
    script.cycle = 0
    for index, (length, kind, addr, value) in enumerate(SETUP_TRANSFERS):
        if index:
            script.at(script.cycle + RESET_GAP)
            script.reset(length)
            # Script.reset leaves the cursor one cycle after the first cycle out of reset
            script.cycle -= 1
        if kind == "R":
            script.read(addr, MAX32, value)
            continue
        script.write(addr, value)
        if addr == H.SBD_REG_TBL_SLOPE:
            # The entry goes to the shadow bank of chain 0, which is then loaded
            script.read(H.SBD_REG_TBL_ADDR, MAX32, 1)
            script.read(chain_reg(0, "ACT_STATUS"), MAX32, H.SBD_ACT_STATUS_LOADED1)
        script.read(addr, MAX32, value)
    script.read(H.SBD_REG_BEAT_COUNT, label=("end", "beat_count"))
    return script


def check_setup_reset(groups, check, windows):
    # The reads above are compared by the bench. The last one has its setup
    # phase in the second cycle after the last reset.
    count = groups["end"]["regs"]["beat_count"]
    check("end/beat_count", count == 1, f"BEAT_COUNT {count}")


# Verify capture discarded on every try

VERIFY_PARTS = (("after", 3, H.SBD_STEP_COMMIT, 76), ("before", 2, H.SBD_STEP_GENERATE, 77))


def verify_skip_script():
    script = loop.Script()
    lr.configure(script)
    for _, chain, _, seed in VERIFY_PARTS:
        lr.prepare_chain(script, chain, lc.coefficients(lc.RESET_TAPS, seed))
    script.write(H.SBD_REG_COMMIT_LEAD, H.SBD_COMMIT_LEAD_MAX)

    # The power floor rises in the step before the verify capture
    for tag, chain, step, _ in VERIFY_PARTS:
        script.read(chain_reg(chain, "ACT_STATUS"), label=(tag, "before"))
        for addr in li.DISCARDS.values():
            script.write(addr, 0)
        script.write(H.SBD_REG_IRQ_STATUS, MAX32)
        script.write(H.SBD_REG_IRQ_ENABLE, li.ENGINE)
        script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_SINGLE
                     | chain << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
        script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
        script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_STEP_MASK, step, lc.ITER_TIMEOUT,
                    label=(tag, "step"))
        script.write(H.SBD_REG_LOW_POWER, MAX32)
        script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "raised_in"))
        li.finish(script, tag, chain)
        script.read(H.SBD_REG_IRQ_STATUS, label=(tag, "irq"))
        script.write(H.SBD_REG_LOW_POWER, H.SBD_RST_LOW_POWER)
        lc.read_memory(script, chain, H.SBD_MEM_COEF, 2 * lc.am.COLUMNS, tag)
    return script


def check_verify_skip(groups, check, windows):
    raised = H.SBD_IRQ_ITER_DONE | H.SBD_IRQ_ROLLBACK | H.SBD_IRQ_SKIPPED
    for tag, chain, step, seed in VERIFY_PARTS:
        group = groups[tag]
        regs = group["regs"]
        check(f"{tag}/raised_in_step", regs["raised_in"] & H.SBD_SEQ_STATUS_STEP_MASK == step,
              f"SEQ_STATUS {regs['raised_in']:08x}")
        bits = regs["irq"] & li.ENGINE
        check(f"{tag}/irq_bits", bits == raised, f"got {li.names(bits)}, want {li.names(raised)}")
        status = regs["status"]
        skipped = field(status, H.SBD_SEQ_STATUS_SKIP_MASK, H.SBD_SEQ_STATUS_SKIP_SHIFT)
        check(f"{tag}/skip_field", skipped == 1 << chain,
              f"SEQ_STATUS {status:08x}, want chain {chain} skipped")
        check(f"{tag}/idle", status & (H.SBD_SEQ_STATUS_BUSY | H.SBD_SEQ_STATUS_STOP
                                       | H.SBD_SEQ_STATUS_STEP_MASK) == 0,
              f"SEQ_STATUS {status:08x}")
        li.check_discards(check, tag, regs, {"lowpwr": TRIES})
        bank = H.SBD_ACT_STATUS_BANK
        check(f"{tag}/bank", regs["act_status"] & (bank | H.SBD_ACT_STATUS_PENDING)
              == regs["before"] & bank,
              f"ACT_STATUS {regs['before']:x} before, {regs['act_status']:x} after")
        lc.check_coefficients(check, f"{tag}/coefficients", group["words"][H.SBD_MEM_COEF],
                              lc.coefficients(lc.RESET_TAPS, seed))
    # The first iteration after reset finishes, so ITER_CYCLES leaves zero
    cycles = groups["after"]["regs"]["iter_cycles"]
    check("after/iter_cycles", 0 < cycles <= lc.ITER_BUDGET, f"ITER_CYCLES {cycles}")
    print(f"  info before/iter_cycles {groups['before']['regs']['iter_cycles']}")


# Two commands in one SEQ_CMD write

PAIR_CHAIN = 2
PAIR_SEED = 78
START, STOP, INIT = H.SBD_SEQ_CMD_START, H.SBD_SEQ_CMD_STOP, H.SBD_SEQ_CMD_INIT
BUSY_PAIRS = (("start_stop", START | STOP), ("stop_init", STOP | INIT),
              ("all", START | STOP | INIT))
IDLE_PAIRS = (("start_stop", START | STOP), ("stop_init", STOP | INIT),
              ("start_init", START | INIT), ("all", START | STOP | INIT))


def cmd_pairs_script():
    chain = PAIR_CHAIN
    script = loop.Script()
    lr.configure(script)
    lr.prepare_chain(script, chain, lc.coefficients(lc.RESET_TAPS, PAIR_SEED))
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_SINGLE | chain << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
    script.write(H.SBD_REG_SEQ_CMD, START)
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_STEP_MASK, H.SBD_STEP_CORRELATE,
                lc.ITER_TIMEOUT, label=("busy", "correlate"))

    # Refused as a whole while busy, so the stop in them must not be taken
    for name, bits in BUSY_PAIRS:
        script.write(H.SBD_REG_SEQ_CMD, bits, err=True)
        script.read(H.SBD_REG_SEQ_STATUS, label=("busy", name))

    # A stop taken in correlate would end the iteration there
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_STEP_MASK, H.SBD_STEP_SOLVE,
                lc.STEP_TIMEOUT, label=("busy", "solve"))
    script.write(H.SBD_REG_SEQ_CMD, STOP)
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, lc.STEP_TIMEOUT,
                label=("busy", "idle"))

    # Refused while idle too, and the engine is brought back to idle should one be taken
    for name, bits in IDLE_PAIRS:
        script.write(H.SBD_REG_IRQ_STATUS, MAX32)
        script.write_any(H.SBD_REG_SEQ_CMD, bits, name)
        script.read(H.SBD_REG_SEQ_STATUS, label=("idle", name))
        script.write(H.SBD_REG_SEQ_CMD, STOP)
        script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, lc.STEP_TIMEOUT,
                    label=("idle", f"{name}_done"))
        script.read(H.SBD_REG_IRQ_STATUS, label=("idle", f"{name}_irq"))
    return script


def check_cmd_pairs(script):
    def analyse(groups, check, windows):
        regs = groups["busy"]["regs"]
        for name, _ in BUSY_PAIRS:
            status = regs[name]
            check(f"busy/{name}_changed_nothing", status & (H.SBD_SEQ_STATUS_BUSY
                                                            | H.SBD_SEQ_STATUS_STOP
                                                            | H.SBD_SEQ_STATUS_STEP_MASK)
                  == H.SBD_SEQ_STATUS_BUSY | H.SBD_STEP_CORRELATE, f"SEQ_STATUS {status:08x}")
        solve = regs["solve"]
        check("busy/reached_solve", solve & H.SBD_SEQ_STATUS_STEP_MASK == H.SBD_STEP_SOLVE,
              f"SEQ_STATUS {solve:08x}")

        answers = script.answers
        check("idle/answers", answers is not None,
              "" if answers else "answers.txt does not match the script")
        if answers is None:
            return
        idle = groups["idle"]["regs"]
        for name, _ in IDLE_PAIRS:
            status = idle[name]
            check(f"idle/{name}_refused", answers[name] == 1, f"pslverr {answers[name]}")
            check(f"idle/{name}_changed_nothing",
                  status & (H.SBD_SEQ_STATUS_BUSY | H.SBD_SEQ_STATUS_STOP) == 0
                  and idle[f"{name}_irq"] & li.ENGINE == 0,
                  f"SEQ_STATUS {status:08x}, then IRQ_STATUS {idle[f'{name}_irq']:08x}")
    return analyse


# Software commit held by a capture, its point past the capture

HELD_CHAIN = 0
HELD_SEED = 79
HELD_START = loop.PERIOD + 4096
HELD_COMMIT_AT = 1536
# Past the end of the capture, which starts about 530 beats after the start
HELD_AHEAD = 4000
HELD_LANE = 2
HELD_BEAT = 0x00C0FFEE
# The late part starts two periods in, past the end of the first part
LATE_START = 2 * loop.PERIOD
# Ahead of the COMMIT write but well before the end of the capture
LATE_AHEAD = 64
# Reads every other cycle from the COMMIT write past the end of the capture
LATE_READS = 1500


def held_commit_script():
    chain = HELD_CHAIN
    status = chain_reg(chain, "ACT_STATUS")
    script = loop.Script()
    lr.configure(script)
    lr.prepare_chain(script, chain, lc.coefficients(lc.RESET_TAPS, HELD_SEED))
    script.read(status, 0xF, H.SBD_ACT_STATUS_BANK | ACT_LOADED)
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_SINGLE | chain << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
    lc.align_to_beat(script, HELD_START, ("held", "start"))
    script.write(H.SBD_REG_SEQ_CMD, START)
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_STEP_MASK, H.SBD_STEP_CAPTURE,
                2 * HELD_COMMIT_AT, label=("held", "capture"))

    # Commit inside the capture, then a second one and a new COMMIT_BEAT while it is held
    commit_beat = HELD_START + HELD_COMMIT_AT
    offset = lc.align_to_beat(script, commit_beat, ("held", "commit"), 2 * HELD_COMMIT_AT)
    point = commit_beat + HELD_AHEAD
    script.write(chain_reg(chain, "COMMIT_BEAT"), point)
    script.write(chain_reg(chain, "COMMIT"), HELD_LANE)
    script.read(status, 0xF, H.SBD_ACT_STATUS_BANK | H.SBD_ACT_STATUS_PENDING | ACT_LOADED)
    script.write(chain_reg(chain, "COMMIT"), 0, err=True)
    script.write(chain_reg(chain, "COMMIT_BEAT"), HELD_BEAT)
    script.read(chain_reg(chain, "COMMIT_BEAT"), MAX32, HELD_BEAT)
    script.read(H.SBD_REG_SEQ_STATUS, label=("held", "step"))

    # Around the point: bank from n + 1, pending clear from n + 4, setup phases at n, n + 2, n + 4
    script.at(point + 1 - offset)
    script.read(status, 0xF, H.SBD_ACT_STATUS_BANK | H.SBD_ACT_STATUS_PENDING | ACT_LOADED)
    script.read(status, 0xF, H.SBD_ACT_STATUS_PENDING | ACT_LOADED)
    script.read(status, 0xF, ACT_LOADED)
    script.read(H.SBD_REG_IRQ_STATUS, H.SBD_IRQ_LATE_COMMIT(chain), 0)
    script.read(H.SBD_REG_SEQ_STATUS, label=("held", "at_point"))
    script.write(H.SBD_REG_SEQ_CMD, STOP)
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, lc.STEP_TIMEOUT,
                label=("held", "idle"))

    # A second held commit whose point passes during the capture, with irq on LATE_COMMIT alone
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)
    script.write(H.SBD_REG_IRQ_ENABLE, H.SBD_IRQ_LATE_COMMIT(chain))
    lc.align_to_beat(script, LATE_START, ("late", "start"))
    script.write(H.SBD_REG_SEQ_CMD, START)
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_STEP_MASK, H.SBD_STEP_CAPTURE,
                2 * HELD_COMMIT_AT, label=("late", "capture"))
    commit_beat = LATE_START + HELD_COMMIT_AT
    lc.align_to_beat(script, commit_beat, ("late", "commit"), 2 * HELD_COMMIT_AT)
    script.write(chain_reg(chain, "COMMIT_BEAT"), commit_beat + LATE_AHEAD)
    script.write(chain_reg(chain, "COMMIT"), HELD_LANE)
    script.read(status, H.SBD_ACT_STATUS_PENDING, H.SBD_ACT_STATUS_PENDING,
                label=("late", "held"))
    for index in range(LATE_READS):
        script.read(H.SBD_REG_SEQ_STATUS, label=("late_steps", index))
    script.read(H.SBD_REG_IRQ_STATUS, label=("late", "irq"))
    script.write(H.SBD_REG_SEQ_CMD, STOP)
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, lc.STEP_TIMEOUT,
                label=("late", "idle"))
    return script


def check_held_late(check, groups, levels):
    """LATE_COMMIT of a held commit is visible three cycles after the capture try ends."""
    group = groups["late_steps"]
    reads = sorted((group["cycles"][index] - 1, value & H.SBD_SEQ_STATUS_STEP_MASK)
                   for index, value in group["regs"].items())
    ends = [(before, after) for (before, was), (after, now) in zip(reads, reads[1:])
            if was == H.SBD_STEP_CAPTURE and now == H.SBD_STEP_ALIGN]
    check("late/capture_ends_in_reads", len(ends) == 1,
          f"{len(ends)} steps from capture to align in {len(reads)} reads")
    bits = groups["late"]["regs"]["irq"]
    check("late/late_commit", bits & H.SBD_IRQ_LATE_COMMIT(HELD_CHAIN), f"IRQ_STATUS {bits:08x}")
    written = groups["late"]["cycles"]["held"]
    cycles, values = levels
    rises = [int(cycle) for cycle, value in zip(cycles, values) if value and cycle > written]
    if not ends or not rises:
        check("late/irq_rise", False, f"irq rises after the COMMIT write: {rises[:2]}")
        return
    # The try ends in a cycle after the last capture read and no later than the first align read
    before, after = ends[0]
    check("late/three_after_try", before + 3 < rises[0] <= after + 3,
          f"irq rises in cycle {rises[0]}, the try ends after cycle {before} and by {after}")


def check_held_commit(script):
    def analyse(groups, check, windows):
        check_held_first(groups, check)
        check_held_late(check, groups, irq_levels(script.folder))
    return analyse


def check_held_first(groups, check):
    # The ACT_STATUS, COMMIT and LATE_COMMIT answers are compared by the bench as they happen
    regs = groups["held"]["regs"]
    step = regs["step"] & H.SBD_SEQ_STATUS_STEP_MASK
    check("held/in_capture", step == H.SBD_STEP_CAPTURE, f"SEQ_STATUS {regs['step']:08x}")
    later = regs["at_point"]
    check("held/point_after_capture", later & H.SBD_SEQ_STATUS_BUSY
          and later & H.SBD_SEQ_STATUS_STEP_MASK > H.SBD_STEP_CAPTURE,
          f"SEQ_STATUS {later:08x} at the point")


# Software accesses to the chain under initialise

INIT_ACCESS_CHAIN = 3
INIT_ACCESS_SEED = 80
INIT_GAIN_LIMIT = 30000
INIT_TABLE, INIT_ENTRY = 0, 1


def init_access_coefficients():
    return lc.coefficients(lc.RESET_TAPS, INIT_ACCESS_SEED)


def init_access_script():
    chain = INIT_ACCESS_CHAIN
    coef = init_access_coefficients()
    gains, slopes = lc.chain_tables(coef, lc.RESET_TAPS, 0)
    coef_word = lc.coefficient_words(coef)[0]
    entry = chain << H.SBD_TBL_ADDR_CHAIN_SHIFT | INIT_TABLE << H.SBD_TBL_ADDR_TABLE_SHIFT | INIT_ENTRY
    script = loop.Script()
    lr.configure(script)
    lc.write_coefficients(script, chain, coef)
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)
    script.write(H.SBD_REG_SEQ_CTRL, chain << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
    script.write(H.SBD_REG_SEQ_CMD, INIT)
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_STEP_MASK, H.SBD_STEP_INIT,
                lc.IDLE_TIMEOUT, label=("init", "step"))

    # The values written equal those the chain holds or gets, so only the answers differ
    script.write_any(chain_reg(chain, "GAIN_LIMIT"), INIT_GAIN_LIMIT, "gain_limit")
    script.read(chain_reg(chain, "GAIN_LIMIT"), label=("init", "gain_limit"))
    script.write(H.SBD_REG_MEM_ADDR, mem_addr(chain, H.SBD_MEM_COEF))
    script.write_any(H.SBD_REG_MEM_DATA, coef_word, "coefficient")
    script.read(H.SBD_REG_MEM_ADDR, label=("init", "mem_addr"))
    script.write(H.SBD_REG_TBL_ADDR, entry)
    script.write(H.SBD_REG_TBL_GAIN, loop.wf.pack_iq(*gains[INIT_TABLE, INIT_ENTRY]))
    script.write_any(H.SBD_REG_TBL_SLOPE, loop.wf.pack_iq(*slopes[INIT_TABLE, INIT_ENTRY]),
                     "table")
    script.read(H.SBD_REG_TBL_ADDR, label=("init", "tbl_addr"))
    script.write_any(chain_reg(chain, "ACT_TAPS"), H.SBD_RST_ACT_TAPS, "taps")
    script.write(chain_reg(chain, "COMMIT_BEAT"), 0)
    script.write_any(chain_reg(chain, "COMMIT"), 0, "commit")
    script.read(chain_reg(chain, "ACT_STATUS"), label=("init", "act_during"))
    script.read(H.SBD_REG_SEQ_STATUS, label=("init", "still"))

    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, lc.IDLE_TIMEOUT,
                label=("init", "idle"))
    script.wait(chain_reg(chain, "ACT_STATUS"), H.SBD_ACT_STATUS_PENDING, 0, lc.IDLE_TIMEOUT,
                label=("init", "no_swap"))
    script.read(chain_reg(chain, "ACT_STATUS"), label=("init", "act_status"))
    script.read(H.SBD_REG_IRQ_STATUS, label=("init", "irq"))
    script.write(chain_reg(chain, "GAIN_LIMIT"), H.SBD_RST_GAIN_LIMIT)

    # Both banks on the DAC, the second through a late commit
    script.write_any(chain_reg(chain, "ACT_CTRL"), 0, "bypass_clear")
    lcon.settle_and_dump(script, "first", chain)
    script.write_any(chain_reg(chain, "COMMIT"), 0, "second_commit")
    lcon.settle_and_dump(script, "second", chain)
    script.read(chain_reg(chain, "ACT_STATUS"), label=("second", "act_status"))
    script.read(chain_reg(chain, "ACT_CTRL"), label=("second", "act_ctrl"))
    return script


def check_init_access(script):
    def analyse(groups, check, windows):
        regs = groups["init"]["regs"]
        still = regs["still"]
        check("init/accesses_in_initialise", still & H.SBD_SEQ_STATUS_STEP_MASK == H.SBD_STEP_INIT,
              f"SEQ_STATUS {still:08x} after the accesses")
        answers = script.answers
        check("init/answers", answers is not None,
              "" if answers else "answers.txt does not match the script")
        if answers is None:
            return
        for name in ("gain_limit", "coefficient", "table", "taps", "commit"):
            check(f"init/{name}_refused", answers[name] == 1, f"pslverr {answers[name]}")

        # Whatever the answer, a refused write changes nothing and a taken one shows
        chain = INIT_ACCESS_CHAIN
        entry = (chain << H.SBD_TBL_ADDR_CHAIN_SHIFT | INIT_TABLE << H.SBD_TBL_ADDR_TABLE_SHIFT
                 | INIT_ENTRY)
        for name, value, refused, taken in (
                ("gain_limit", regs["gain_limit"], H.SBD_RST_GAIN_LIMIT, INIT_GAIN_LIMIT),
                ("mem_addr", regs["mem_addr"], mem_addr(chain, H.SBD_MEM_COEF),
                 mem_addr(chain, H.SBD_MEM_COEF, 1)),
                ("tbl_addr", regs["tbl_addr"], entry, entry + 1)):
            answer = {"gain_limit": "gain_limit", "mem_addr": "coefficient",
                      "tbl_addr": "table"}[name]
            want = refused if answers[answer] else taken
            check(f"init/{name}_follows_answer", value == want,
                  f"read {value:x}, want {want:x} for pslverr {answers[answer]}")

        # Initialise leaves both banks loaded with the tables of the current coefficients
        act = regs["act_status"]
        check("init/both_loaded", act & (ACT_LOADED | H.SBD_ACT_STATUS_PENDING) == ACT_LOADED,
              f"ACT_STATUS {act:x}")
        if answers["bypass_clear"]:
            check("first/bypass_cleared", False, f"bypass clear refused, ACT_STATUS {act:x}")
            return
        coef = init_access_coefficients()
        for tag in ("first", "second"):
            lcon.check_dac(check, tag, windows.get(tag), chain, coef,
                           lc.coefficients(lc.RESET_TAPS, INIT_ACCESS_SEED + 1))
        banks = (act & H.SBD_ACT_STATUS_BANK, groups["second"]["regs"]["act_status"]
                 & H.SBD_ACT_STATUS_BANK)
        check("second/swapped", answers["second_commit"] == 0 and banks[0] != banks[1],
              f"pslverr {answers['second_commit']}, bank {banks[0]} then {banks[1]}")
    return analyse


# Stop in the hold-off between two tries of a capture

HOLDOFF_CHAIN = 1
HOLDOFF_SEED = 83
HOLDOFF_CYCLES = 4096


def stop_holdoff_script():
    chain = HOLDOFF_CHAIN
    script = loop.Script()
    lr.configure(script)
    lr.prepare_chain(script, chain, lc.coefficients(lc.RESET_TAPS, HOLDOFF_SEED))
    for addr in li.DISCARDS.values():
        script.write(addr, 0)
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)
    script.write(H.SBD_REG_IRQ_ENABLE, li.ENGINE)
    script.write(H.SBD_REG_RETRY, HOLDOFF_CYCLES << H.SBD_RETRY_HOLDOFF_SHIFT | TRIES)
    script.write(H.SBD_REG_LOW_POWER, MAX32)
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_SINGLE | chain << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
    script.write(H.SBD_REG_SEQ_CMD, START)

    # The first discard opens the hold-off, and the stop follows within a poll
    script.wait(H.SBD_REG_DISCARD_LOWPWR, MAX32, 0, lc.ITER_TIMEOUT, not_equal=True,
                label=("stop", "discarded"))
    li.stop_at_once(script, "stop")
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, lc.STEP_TIMEOUT,
                label=("stop", "idle"))
    script.read(H.SBD_REG_SEQ_STATUS, label=("stop", "status"))
    script.read(H.SBD_REG_IRQ_STATUS, label=("stop", "irq"))
    for name, addr in li.DISCARDS.items():
        script.read(addr, label=("stop", name))
    script.read(chain_reg(chain, "ACT_STATUS"), label=("stop", "act_status"))
    script.write(H.SBD_REG_LOW_POWER, H.SBD_RST_LOW_POWER)
    script.write(H.SBD_REG_RETRY, H.SBD_RST_RETRY)
    lc.read_memory(script, chain, H.SBD_MEM_COEF, 2 * lc.am.COLUMNS, "stop")
    return script


def check_stop_holdoff(groups, check, windows):
    group = groups["stop"]
    regs = group["regs"]
    li.check_stop_at_once(check, "stop", regs, H.SBD_STEP_CAPTURE, "capture")

    # A stop before the commit, with no further try and nothing skipped
    li.check_idle(check, "stop", regs)
    bits = regs["irq"] & li.ENGINE
    check("stop/no_event", bits == 0, li.names(bits))
    li.check_discards(check, "stop", regs, {"lowpwr": 1})
    act = regs["act_status"]
    check("stop/banks", act & 0xF == H.SBD_ACT_STATUS_BANK | ACT_LOADED, f"ACT_STATUS {act:x}")
    lc.check_coefficients(check, "stop/coefficients", group["words"][H.SBD_MEM_COEF],
                          lc.coefficients(lc.RESET_TAPS, HOLDOFF_SEED))


# Mode and chain changes while an iteration runs

SWITCH_CHAINS = (1, 2, 3)
SWITCH_SEED = 84
SWITCH_MASK = 0b0110
SWITCH_TO = 3
SWITCH_LOOK = 4000
SWITCH_IDLE_LOOK = 20000


def switch_step(script, tag, step, name):
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_STEP_MASK, step, lc.ITER_TIMEOUT,
                label=(tag, name))


def mode_switch_script():
    script = loop.Script()
    lr.configure(script)
    for chain in SWITCH_CHAINS:
        lr.prepare_chain(script, chain, lc.coefficients(lc.RESET_TAPS, SWITCH_SEED + chain))
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)
    script.write(H.SBD_REG_IRQ_ENABLE, li.ENGINE)

    # Single iteration on chain 1, the chain field and MU rewritten in its capture
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_SINGLE | 1 << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
    script.write(H.SBD_REG_SEQ_CMD, START)
    switch_step(script, "single", H.SBD_STEP_CAPTURE, "capture")
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_SINGLE
                 | SWITCH_TO << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
    script.write(H.SBD_REG_MU, 0)
    switch_step(script, "single", H.SBD_STEP_SOLVE, "solve")
    script.write(H.SBD_REG_SEQ_CMD, STOP)
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, lc.STEP_TIMEOUT,
                label=("single", "idle"))
    script.write(H.SBD_REG_MU, H.SBD_RST_MU)
    for memory in (H.SBD_MEM_COEF, H.SBD_MEM_PENDING):
        lc.read_memory(script, 1, memory, 2 * lc.am.COLUMNS, "single")

    # Continuous mode switched to a single iteration on another chain in the first capture
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_CONTINUOUS
                 | SWITCH_MASK << H.SBD_SEQ_CTRL_MASK_SHIFT)
    script.write(H.SBD_REG_SEQ_CMD, START)
    switch_step(script, "continuous", H.SBD_STEP_CAPTURE, "capture")
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_SINGLE
                 | SWITCH_TO << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
    switch_step(script, "continuous", H.SBD_STEP_SOLVE, "solve")
    script.wait(H.SBD_REG_IRQ_STATUS, li.ENGINE, 0, lc.ITER_TIMEOUT, not_equal=True,
                label=("continuous", "event"))
    script.read(H.SBD_REG_IRQ_STATUS, label=("continuous", "irq"))
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)
    script.at(script.cycle + SWITCH_LOOK)
    script.read(H.SBD_REG_SEQ_STATUS, label=("continuous", "next"))

    # The single iteration that follows runs to its end, and the engine stays idle
    script.wait(H.SBD_REG_IRQ_STATUS, li.ENGINE, 0, lc.ITER_TIMEOUT, not_equal=True,
                label=("following", "event"))
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, lc.IDLE_TIMEOUT,
                label=("following", "idle"))
    script.read(H.SBD_REG_IRQ_STATUS, label=("following", "irq"))
    script.at(script.cycle + SWITCH_IDLE_LOOK)
    script.read(H.SBD_REG_SEQ_STATUS, label=("following", "later"))
    return script


def check_mode_switch(groups, check, windows):
    def chain_of(value):
        return field(value, H.SBD_SEQ_STATUS_CHAIN_MASK, H.SBD_SEQ_STATUS_CHAIN_SHIFT)

    single = groups["single"]["regs"]
    check("single/keeps_chain", chain_of(single["capture"]) == 1 and chain_of(single["solve"]) == 1,
          f"SEQ_STATUS {single['capture']:08x} in capture, {single['solve']:08x} in solve")

    # MU written in capture is read by the update at the end of solve
    words = groups["single"]["words"]
    same = words[H.SBD_MEM_PENDING] == words[H.SBD_MEM_COEF]
    check("single/mu_zero_applies", same,
          "pending equals current" if same else "pending differs from current under MU 0")
    lc.check_coefficients(check, "single/current_kept", words[H.SBD_MEM_COEF],
                          lc.coefficients(lc.RESET_TAPS, SWITCH_SEED + 1))

    regs = groups["continuous"]["regs"]
    first = chain_of(regs["capture"])
    check("continuous/first_in_mask", SWITCH_MASK >> first & 1, f"chain {first}")
    check("continuous/keeps_chain", chain_of(regs["solve"]) == first,
          f"SEQ_STATUS {regs['solve']:08x} in solve, chain {first} selected")
    bits = regs["irq"] & li.ENGINE
    check("continuous/finished", bits & H.SBD_IRQ_ITER_DONE
          and not bits & (H.SBD_IRQ_SKIPPED | H.SBD_IRQ_PIVOT_FAIL | H.SBD_IRQ_ALIGN_FAIL),
          li.names(bits))
    following = regs["next"]
    check("continuous/single_on_new_chain", following & H.SBD_SEQ_STATUS_BUSY
          and chain_of(following) == SWITCH_TO
          and following & H.SBD_SEQ_STATUS_STEP_MASK != H.SBD_STEP_IDLE,
          f"SEQ_STATUS {following:08x} {SWITCH_LOOK} cycles after the iteration on chain "
          f"{first}")
    regs = groups["following"]["regs"]
    bits = regs["irq"] & li.ENGINE
    check("following/finished", bits & H.SBD_IRQ_ITER_DONE
          and not bits & (H.SBD_IRQ_SKIPPED | H.SBD_IRQ_PIVOT_FAIL | H.SBD_IRQ_ALIGN_FAIL),
          li.names(bits))
    later = regs["later"]
    check("following/stays_idle", later & (H.SBD_SEQ_STATUS_BUSY | H.SBD_SEQ_STATUS_STEP_MASK)
          == 0, f"SEQ_STATUS {later:08x} {SWITCH_IDLE_LOOK} cycles after the single iteration")


# Round end at a switch from continuous to single mode

# Chains 0 and 3 transmit nothing, so their one try is discarded for low power
# and the chain is skipped. On chains 1 and 2 the delay search fails, which
# ends the iteration without a skip.
ROUND_QUIET = (0, 3)
ROUND_RETRY = 64 << H.SBD_RETRY_HOLDOFF_SHIFT | 1
ROUND_SETTLE = 100
ROUND_MASK = 0b0011
ROUND_RUNNING = 1
ROUND_LAP_MASK = 0b1011
# Single-mode chain written in the capture of chain 1, and the skip field read
# in that capture, in the capture of the single iteration and after it
ROUND_SWITCHES = (("to_skipped", 3, (0b0000, 0b0001, 0b1000)),
                  ("to_aligned", 2, (0b1000, 0b0001, 0b0000)))
# Without a switch: in the capture of chain 3, in that of chain 0 after the
# wrap, and after idle mode has ended that iteration
ROUND_LAP_FIELDS = (0b0000, 0b1001, 0b0001)
# One chain in the mask: every iteration is a round. Read after the first
# skip, in the capture of the second iteration and after idle mode
ROUND_ALONE_MASK = 0b1000
ROUND_ALONE_FIELDS = (0b0001, 0b1000, 0b1000)
ROUND_EVENTS = {"to_skipped": H.SBD_IRQ_SKIPPED | H.SBD_IRQ_ALIGN_FAIL,
                "to_aligned": H.SBD_IRQ_SKIPPED | H.SBD_IRQ_ALIGN_FAIL,
                "lap": H.SBD_IRQ_SKIPPED | H.SBD_IRQ_ALIGN_FAIL,
                "alone": H.SBD_IRQ_SKIPPED}
ROUND_LOW_POWER = {"to_skipped": 2, "to_aligned": 1, "lap": 3, "alone": 2}


def round_stimulus(chain):
    beats, valid = loop.stimulus(chain)
    if chain in ROUND_QUIET:
        beats = np.zeros_like(beats)
    return beats, valid


def wait_chain_step(script, tag, name, chain, step):
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_STEP_MASK | H.SBD_SEQ_STATUS_CHAIN_MASK,
                chain << H.SBD_SEQ_STATUS_CHAIN_SHIFT | step, lc.ITER_TIMEOUT, label=(tag, name))


def start_continuous(script, mask):
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_CONTINUOUS | mask << H.SBD_SEQ_CTRL_MASK_SHIFT)
    script.write(H.SBD_REG_SEQ_CMD, START)


def round_end(script, tag):
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, lc.ITER_TIMEOUT,
                label=(tag, "idle"))
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "status"))
    script.read(H.SBD_REG_IRQ_STATUS, label=(tag, "irq"))
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)
    for name, addr in li.DISCARDS.items():
        script.read(addr, label=(tag, name))
        script.write(addr, MAX32)


def round_switch_script():
    script = loop.Script()
    lr.configure(script)
    script.write(H.SBD_REG_ALIGN_RATIO, li.ALIGN_RATIO_MAX)
    script.write(H.SBD_REG_RETRY, ROUND_RETRY)
    script.write(H.SBD_REG_SETTLE, ROUND_SETTLE)
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)

    # Chain 0 skipped, then single mode on a higher chain written while chain 1 runs
    for tag, chain, _ in ROUND_SWITCHES:
        start_continuous(script, ROUND_MASK)
        wait_chain_step(script, tag, "running", ROUND_RUNNING, H.SBD_STEP_CAPTURE)
        script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_SINGLE
                     | chain << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
        wait_chain_step(script, tag, "single", chain, H.SBD_STEP_CAPTURE)
        round_end(script, tag)

    # No switch: the round ends at the wrap to chain 0, and idle mode ends the next one
    tag = "lap"
    start_continuous(script, ROUND_LAP_MASK)
    wait_chain_step(script, tag, "last", 3, H.SBD_STEP_CAPTURE)
    wait_chain_step(script, tag, "wrapped", 0, H.SBD_STEP_CAPTURE)
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_IDLE)
    round_end(script, tag)

    # One chain: the round ends with every iteration, not only at idle
    tag = "alone"
    start_continuous(script, ROUND_ALONE_MASK)
    wait_chain_step(script, tag, "first", 3, H.SBD_STEP_CAPTURE)
    script.wait(H.SBD_REG_IRQ_STATUS, H.SBD_IRQ_SKIPPED, 0, lc.ITER_TIMEOUT, not_equal=True,
                label=(tag, "skipped"))
    wait_chain_step(script, tag, "again", 3, H.SBD_STEP_CAPTURE)
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_IDLE)
    round_end(script, tag)
    return script


def check_round_switch(groups, check, windows):
    def skip_field(value):
        return field(value, H.SBD_SEQ_STATUS_SKIP_MASK, H.SBD_SEQ_STATUS_SKIP_SHIFT)

    runs = [(tag, ("running", "single", "status"), fields) for tag, _, fields in ROUND_SWITCHES]
    runs.append(("lap", ("last", "wrapped", "status"), ROUND_LAP_FIELDS))
    runs.append(("alone", ("first", "again", "status"), ROUND_ALONE_FIELDS))
    for tag, names, fields in runs:
        regs = groups[tag]["regs"]
        for name, want in zip(names, fields):
            got = skip_field(regs[name])
            check(f"{tag}/skip_field_{name}", got == want,
                  f"SEQ_STATUS {regs[name]:08x}, SEQ_STATUS[19:16] {got:04b}, want {want:04b}")
        status = regs["status"]
        check(f"{tag}/idle", status & (H.SBD_SEQ_STATUS_BUSY | H.SBD_SEQ_STATUS_STOP
                                       | H.SBD_SEQ_STATUS_STEP_MASK) == 0,
              f"SEQ_STATUS {status:08x}")

        # One low-power discard per skipped iteration, so no other chain was skipped
        bits = regs["irq"] & li.ENGINE
        check(f"{tag}/events", bits == ROUND_EVENTS[tag],
              f"got {li.names(bits)}, want {li.names(ROUND_EVENTS[tag])}")
        li.check_discards(check, tag, regs, {"lowpwr": ROUND_LOW_POWER[tag]})


# COMMIT_BEAT written while the engine commits on the chain

BEAT_CHAIN = 2
BEAT_SEED = 85
# Both points lie in the past, so a swap that took either would be late
OLD_BEAT, NEW_BEAT = 0, 5
SWAP_WAIT = H.SBD_COMMIT_LEAD_MAX + 64


def engine_beat_script():
    chain = BEAT_CHAIN
    status = chain_reg(chain, "ACT_STATUS")
    script = loop.Script()
    lr.configure(script)
    lr.prepare_chain(script, chain, lc.coefficients(lc.RESET_TAPS, BEAT_SEED))
    script.read(status, 0xF, H.SBD_ACT_STATUS_BANK | ACT_LOADED)
    script.write(chain_reg(chain, "COMMIT_BEAT"), OLD_BEAT)
    script.write(H.SBD_REG_COMMIT_LEAD, H.SBD_COMMIT_LEAD_MAX)
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)
    script.write(H.SBD_REG_IRQ_ENABLE, li.ENGINE)
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_SINGLE | chain << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
    script.write(H.SBD_REG_SEQ_CMD, START)
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_STEP_MASK, H.SBD_STEP_COMMIT,
                lc.ITER_TIMEOUT, label=("commit", "at_commit"))
    script.write(chain_reg(chain, "COMMIT_BEAT"), NEW_BEAT)
    script.read(chain_reg(chain, "COMMIT_BEAT"), MAX32, NEW_BEAT)
    script.read(status, label=("commit", "pending"))

    # Both vectors read while the swap is pending, and MU changed after solve
    script.write(H.SBD_REG_MU, 0)
    for memory in (H.SBD_MEM_COEF, H.SBD_MEM_PREV):
        lc.read_memory(script, chain, memory, 2 * lc.am.COLUMNS, "commit")
    script.read(status, label=("commit", "after_reads"))
    script.wait(status, H.SBD_ACT_STATUS_BANK, 0, SWAP_WAIT, label=("commit", "swapped"))
    script.read(H.SBD_REG_IRQ_STATUS, H.SBD_IRQ_LATE_COMMIT(chain), 0)
    script.wait(H.SBD_REG_IRQ_STATUS, li.ENGINE, 0, lc.ITER_TIMEOUT, not_equal=True,
                label=("commit", "event"))
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, lc.IDLE_TIMEOUT,
                label=("commit", "idle"))
    script.read(H.SBD_REG_IRQ_STATUS, label=("commit", "irq"))
    script.read(chain_reg(chain, "COMMIT_BEAT"), MAX32, NEW_BEAT)
    script.write(H.SBD_REG_MU, H.SBD_RST_MU)
    for memory in (H.SBD_MEM_COEF, H.SBD_MEM_PREV, H.SBD_MEM_PENDING):
        lc.read_memory(script, chain, memory, 2 * lc.am.COLUMNS, "end")
    return script


def check_engine_beat(groups, check, windows):
    # COMMIT_BEAT and the late bit are compared by the bench as they are read
    group = groups["commit"]
    regs, cycles = group["regs"], group["cycles"]
    check("commit/engine_pending", regs["pending"] & H.SBD_ACT_STATUS_PENDING,
          f"ACT_STATUS {regs['pending']:x} in commit")
    delay = cycles["swapped"] - cycles["at_commit"]
    check("commit/swap_within_lead", delay <= SWAP_WAIT, f"bank changed {delay} cycles on")
    bits = regs["irq"]
    check("commit/iteration_done", bits & H.SBD_IRQ_ITER_DONE
          and not bits & H.SBD_IRQ_LATE_COMMIT(BEAT_CHAIN), f"IRQ_STATUS {bits:08x}")

    # In commit, after the swap request, the pending vector is current and the old one previous
    during, end = group["words"], groups["end"]["words"]
    old = coefficient_words(BEAT_SEED)
    check("commit/reads_while_pending", regs["after_reads"] & H.SBD_ACT_STATUS_PENDING,
          f"ACT_STATUS {regs['after_reads']:x} after the reads")
    for name, ok in (("mu_after_solve_ignored", end[H.SBD_MEM_PENDING] != old),
                     ("current_is_pending", during[H.SBD_MEM_COEF] == end[H.SBD_MEM_PENDING]),
                     ("previous_is_old", during[H.SBD_MEM_PREV] == old)):
        check(f"commit/{name}", ok)
    want = old if bits & H.SBD_IRQ_ROLLBACK else end[H.SBD_MEM_PENDING]
    check("end/current", end[H.SBD_MEM_COEF] == want,
          "rolled back" if bits & H.SBD_IRQ_ROLLBACK else "kept")


CASES = {
    "edge_stop_idle": (stop_idle_script, check_stop_idle),
    "edge_mem_end": (mem_end_script, lambda script: check_mem_end),
    "edge_commit_beat_pending": (commit_beat_script, check_commit_beat),
    "edge_setup_in_reset": (setup_reset_script, lambda script: check_setup_reset),
    "edge_verify_skip": (verify_skip_script, lambda script: check_verify_skip),
    "edge_cmd_pairs": (cmd_pairs_script, check_cmd_pairs),
    "edge_held_commit": (held_commit_script, check_held_commit),
    "edge_init_access": (init_access_script, check_init_access),
    "edge_stop_holdoff": (stop_holdoff_script, lambda script: check_stop_holdoff),
    "edge_mode_switch": (mode_switch_script, lambda script: check_mode_switch),
    "edge_round_switch": (round_switch_script, lambda script: check_round_switch,
                          round_stimulus),
    "edge_engine_commit_beat": (engine_beat_script, lambda script: check_engine_beat),
}


def run_case(binary, name):
    make_script, make_checker, *stimulus = CASES[name]
    script = make_script()
    checker = make_checker(script)

    def analyse(groups, check, folder):
        script.answers = loop.read_answers(folder, script)
        script.folder = folder
        checker(groups, check, dict(zip(script.dump_tags, loop.read_dumps(folder))))

    return lc.run_script(binary, name, script, analyse, *stimulus)


if __name__ == "__main__":
    sys.exit(lc.main(__doc__, CASES, run_case))
