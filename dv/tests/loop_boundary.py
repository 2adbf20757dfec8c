#!/usr/bin/env python3
"""Closed-loop cases of the registers at the edges of iterations and resets."""
import os
import sys

import numpy as np

import loop
import loop_cases as lc
from cases_header import load_header

sm = loop.sm
H = load_header()
MAX32 = 0xFFFFFFFF

CHAIN = 0
SETTLE = 16
# The stop lands in the capture, so the iteration ends when the capture does
STOP_AFTER = 200
# Reads from well inside the capture to well after the engine is idle again
BURST_FROM = 2500
BURST_READS = 300
CHECK_BEATS = 120


class Script(loop.Script):
    """Loop script with reads whose pslverr is logged rather than compared."""

    def read_any(self, addr, label=None):
        self.cmds.append(("RANY", self.cycle, addr))
        self.labels.append(label)
        self.cycle += 2

    def read_held(self, addr, hold, err=False, label=None):
        """A read held through the reset just placed, completing in the second cycle after it."""
        self.cmds.append(("RHELD", self.cycle, addr, hold, int(err)))
        self.labels.append(label)
        self.cycle += 2

    def text(self):
        lines = []
        plain = loop.Script()
        for index, command in enumerate(self.cmds):
            if command[0] == "RANY":
                lines.append(f"RANY {command[1]} {command[2]:04x}")
                continue
            if command[0] == "RHELD":
                lines.append(f"R {command[1]} {command[2]:04x} 00000000 00000000 {command[4]} "
                             f"{command[3]}")
                continue
            plain.cmds = [command]
            plain.refused = {0} if index in self.refused else set()
            lines.append(plain.text().strip())
        return "\n".join(lines) + "\n"


def mem_addr(memory, word=0):
    return CHAIN << H.SBD_MEM_ADDR_CHAIN_SHIFT | memory << H.SBD_MEM_ADDR_MEM_SHIFT | word


# MEM_DATA reads of the z buffer while a stopped iteration ends

def end_of_busy_round(script, tag, phase):
    script.write(H.SBD_REG_MEM_ADDR, mem_addr(H.SBD_MEM_Z))
    start = script.cycle
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
    script.at(start + STOP_AFTER)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_STOP)
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "stopping"))

    script.at(start + BURST_FROM + phase)
    for index in range(BURST_READS):
        script.read_any(H.SBD_REG_MEM_DATA, label=(tag, "burst", index))
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, lc.IDLE_TIMEOUT,
                label=(tag, "idle"))

    script.write(H.SBD_REG_MEM_ADDR, mem_addr(H.SBD_MEM_Z))
    for index in range(3 * CHECK_BEATS):
        script.read(H.SBD_REG_MEM_DATA, label=(tag, "idle", index))


def end_of_busy_script():
    script = Script()
    script.read(sm.REG_ID, MAX32, sm.BLOCK_ID)
    script.write(H.SBD_REG_SETTLE, SETTLE)
    # One try, so a discarded capture ends the iteration at the same cycle as a stopped one
    script.write(H.SBD_REG_RETRY, 1)
    # Start once the first transmit beats have reached the DAC
    script.at(4 * sm.DP_LAT)
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_SINGLE | CHAIN << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
    end_of_busy_round(script, "even", 0)
    end_of_busy_round(script, "odd", 1)
    return script


def logged_reads(script, folder):
    """Data and pslverr of every labelled read, by label."""
    entries = []
    with open(os.path.join(folder, "reads.txt")) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) > 5 and fields[5] == "wait":
                continue
            entries.append((int(fields[3], 16), int(fields[4])))
    if len(entries) != len(script.labels):
        raise ValueError(f"{len(entries)} reads logged for {len(script.labels)} in the script")
    return {label: entry for label, entry in zip(script.labels, entries) if label is not None}


def stimulus_words(beats, first):
    """MEM_DATA words of the z buffer from buffer word 0 on, when word 0 holds beat first."""
    period = len(beats)

    def word(index):
        i, q = beats[(first + index // 3) % period, index % 3]
        return int(q) << 16 & 0xFFFF0000 | int(i) & 0xFFFF

    return word


def check_end_of_busy(script):
    def analyse(groups, check, folder):
        reads = logged_reads(script, folder)
        beats = loop.stimulus(CHAIN)[0]
        for tag in ("even", "odd"):
            stopping = reads[(tag, "stopping")][0]
            check(f"{tag}/stopped_in_capture", stopping & H.SBD_SEQ_STATUS_STEP_MASK
                  == H.SBD_STEP_CAPTURE and stopping & H.SBD_SEQ_STATUS_STOP,
                  f"SEQ_STATUS {stopping:08x}")

            # In bypass with CFR off the buffer holds the transmit beats themselves
            idle = [reads[(tag, "idle", index)][0] for index in range(3 * CHECK_BEATS)]
            runs = lc.find_run(beats, lc.capture_beats(idle))
            first = next((start for start, matched in runs if matched == CHECK_BEATS), None)
            check(f"{tag}/buffer_is_stimulus", first is not None,
                  f"best run {max((m for _, m in runs), default=0)} of {CHECK_BEATS} beats")
            if first is None:
                continue
            expected = stimulus_words(beats, first)

            # Refused reads step nothing, so the k-th accepted read is word k
            burst = [reads[(tag, "burst", index)] for index in range(BURST_READS)]
            accepted = [data for data, slverr in burst if not slverr]
            check(f"{tag}/burst_spans_end", burst[0][1] == 1 and burst[-1][1] == 0
                  and 0 < len(accepted) <= 3 * CHECK_BEATS,
                  f"{len(accepted)} of {BURST_READS} accepted")
            wrong = [(index, data, expected(index)) for index, data in enumerate(accepted)
                     if data != expected(index)]
            check(f"{tag}/accepted_reads_match", not wrong,
                  ", ".join(f"word {index} read {data:08x} for {want:08x}"
                            for index, data, want in wrong[:4]))

    return analyse


# ACT_CTRL after an initialise that started in bypass

INIT_CHAIN = 1
INIT_CTRL = H.SBD_ACT_CTRL_BYPASS | (1 << H.SBD_ACT_CTRL_SHIFT_SHIFT)


def init_bypass_script():
    script = Script()
    script.read(sm.REG_ID, MAX32, sm.BLOCK_ID)
    bypass = sm.chain_addr(INIT_CHAIN, sm.REG_ACT_CTRL)
    status = sm.chain_addr(INIT_CHAIN, sm.REG_ACT_STATUS)
    script.write(bypass, INIT_CTRL)
    script.read(bypass, label=("init", "ctrl_before"))
    script.write(H.SBD_REG_SEQ_CTRL, INIT_CHAIN << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_INIT)
    script.read(H.SBD_REG_SEQ_STATUS, label=("init", "started"))
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, lc.IDLE_TIMEOUT,
                label=("init", "idle"))
    script.read(bypass, label=("init", "ctrl_after"))
    script.read(status, label=("init", "status_after"))
    script.read(sm.REG_IRQ_STATUS, label=("init", "irq"))
    return script


def check_init_bypass(script):
    def analyse(groups, check, folder):
        regs = groups["init"]["regs"]
        started = regs["started"]
        check("init/started", started & H.SBD_SEQ_STATUS_BUSY
              and started & H.SBD_SEQ_STATUS_STEP_MASK == H.SBD_STEP_INIT,
              f"SEQ_STATUS {started:08x}")
        loaded = H.SBD_ACT_STATUS_LOADED0 | H.SBD_ACT_STATUS_LOADED1
        pending = H.SBD_ACT_STATUS_PENDING
        check("init/both_loaded", regs["status_after"] & (loaded | pending) == loaded,
              f"ACT_STATUS {regs['status_after']:08x}")
        check("init/no_engine_event", not regs["irq"] & loop.IRQ_ENGINE,
              f"IRQ_STATUS {regs['irq']:08x}")

        # Bypass with index shift 1 before, the shift alone after
        check("init/bypass_before", regs["ctrl_before"] == INIT_CTRL,
              f"ACT_CTRL {regs['ctrl_before']:08x}")
        check("init/bypass_cleared", regs["ctrl_after"] == INIT_CTRL & ~H.SBD_ACT_CTRL_BYPASS,
              f"ACT_CTRL {regs['ctrl_after']:08x}")

    return analyse


def run_case(binary, name):
    script, analyse = CASES[name]
    built = script()
    return lc.run_script(binary, name, built, analyse(built))


# MEM_DATA reads of the z buffer across short resets

RESET_SETTLE = 16
# m_obs_sel takes the chain in the second select cycle, and the capture starts SETTLE + 20 later
CAPTURE_AFTER_START = 2 + 20
RESET_LENGTHS = (1, 2, 3)
# Setup phase in the first cycle after the reset, in its last cycle, in the
# cycle before it or in its first cycle, the last two held through the reset
FORMS = ("first", "last", "held_before", "held_in_reset")
FAR_ITEM = 1000
FAR_STEP = 61
BUFFER_CHECK_WORDS = 24
# A select step long enough for a reset to land in it
BUSY_SETTLE = 4000
RESET_IN_SELECT = 300


def forms(length):
    return [form for form in FORMS if form != "held_in_reset" or length > 1]


def fill_buffer(script):
    """One iteration stopped in its capture, so the z buffer holds transmit beats from a known one.

    No wait comes before the start, so the script cycle of the start is its
    bench cycle, and in bypass with the CFR off the buffer word 0 holds the
    transmit beat on the DAC SETTLE + 22 cycles after the start.
    """
    script.read(sm.REG_ID, MAX32, sm.BLOCK_ID)
    script.write(H.SBD_REG_SETTLE, RESET_SETTLE)
    script.write(H.SBD_REG_RETRY, 1)
    script.at(4 * sm.DP_LAT)
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_SINGLE | CHAIN << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
    start = script.cycle
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
    script.at(start + STOP_AFTER)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_STOP)
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, lc.IDLE_TIMEOUT)
    script.first_beat = (start + CAPTURE_AFTER_START + RESET_SETTLE - sm.DP_LAT) % loop.PERIOD

    script.write(H.SBD_REG_MEM_ADDR, mem_addr(H.SBD_MEM_Z))
    for index in range(BUFFER_CHECK_WORDS):
        script.read(H.SBD_REG_MEM_DATA, label=("buffer", index))


def reset_run(script, tag, length, form, memory, far, busy):
    """A MEM_DATA read set up around a reset, after the RAM was last read at a far word."""
    script.write(H.SBD_REG_MEM_ADDR, mem_addr(memory, far))
    script.read(H.SBD_REG_MEM_DATA, label=(tag, "far"))
    if busy:
        script.write(H.SBD_REG_SETTLE, BUSY_SETTLE)
        script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_SINGLE
                     | CHAIN << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
        start = script.cycle
        script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
        script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "status"))
        script.at(start + RESET_IN_SELECT)

    script.reset(length)
    if form == "first":
        script.read_any(H.SBD_REG_MEM_DATA, label=(tag, "read"))
    elif form == "last":
        script.cycle -= 1
        script.read_any(H.SBD_REG_MEM_DATA, label=(tag, "read"))
    else:
        # Held from the cycle before the reset or from its first cycle to the
        # second cycle after it, where the cursor of the script now stands
        hold = length + 1 if form == "held_before" else length
        script.read_held(H.SBD_REG_MEM_DATA, hold, True, label=(tag, "read"))
    script.read(H.SBD_REG_MEM_ADDR, label=(tag, "addr"))
    script.read(H.SBD_REG_MEM_DATA, label=(tag, "next"))


def mem_reset_runs(busy):
    runs = []
    for length in RESET_LENGTHS:
        for form in forms(length):
            for memory in (H.SBD_MEM_Z,) if busy else (H.SBD_MEM_Z, H.SBD_MEM_Y):
                index = len(runs)
                far = 3 * (FAR_ITEM + FAR_STEP * index) + index % 3
                tag = f"{'busy_' if busy else ''}{form}{length}_{'zy'[memory]}"
                runs.append((tag, length, form, memory, far))
    # A held read is compared by the bench, so those come last and a wrong
    # answer there leaves the other runs logged
    runs.sort(key=lambda run: run[2].startswith("held"))
    return runs


def mem_reset_script(busy):
    script = Script()
    script.busy = busy
    fill_buffer(script)
    for tag, length, form, memory, far in mem_reset_runs(busy):
        reset_run(script, tag, length, form, memory, far, busy)
    return script


def check_mem_reset(script):
    busy = script.busy

    def analyse(groups, check, folder):
        reads = logged_reads(script, folder)
        beats = loop.stimulus(CHAIN)[0]
        word = stimulus_words(beats, script.first_beat)

        got = [reads[("buffer", index)][0] for index in range(BUFFER_CHECK_WORDS)]
        wrong = [index for index in range(BUFFER_CHECK_WORDS) if got[index] != word(index)]
        runs = lc.find_run(beats, lc.capture_beats(got))
        found = [start for start, matched in runs if matched == BUFFER_CHECK_WORDS // 3]
        check("buffer_is_stimulus", not wrong,
              f"words {wrong[:4]} differ from the stimulus from beat {script.first_beat}, "
              f"and match it from beats {found[:4]}" if wrong else "")

        for tag, length, form, memory, far in mem_reset_runs(busy):
            far_data, _ = reads[(tag, "far")]
            data, slverr = reads[(tag, "read")]
            addr, _ = reads[(tag, "addr")]
            next_data, next_slverr = reads[(tag, "next")]
            stale = [word(3 * ((far + 1) // 3) + part) for part in range(3)]
            if memory == H.SBD_MEM_Z:
                check(f"{tag}/far_word", far_data == word(far)
                      and all(value != word(0) for value in stale),
                      f"word {far} read {far_data:08x} for {word(far):08x}, "
                      f"RAM last read at item {(far + 1) // 3}")
            if busy:
                status, _ = reads[(tag, "status")]
                check(f"{tag}/select", status & H.SBD_SEQ_STATUS_BUSY
                      and status & H.SBD_SEQ_STATUS_STEP_MASK == H.SBD_STEP_SELECT,
                      f"SEQ_STATUS {status:08x}")

            # Set up in reset, in the first cycle after it or held through it, so
            # refused whether the engine was busy or not
            check(f"{tag}/refused", slverr == 1 and data == 0,
                  f"pslverr {slverr}, prdata {data:08x}")
            check(f"{tag}/address", addr == 0, f"MEM_ADDR {addr:08x}")
            check(f"{tag}/next_word", next_slverr == 0 and next_data == word(0),
                  f"pslverr {next_slverr}, read {next_data:08x} for {word(0):08x}")

    return analyse


# MEM_DATA reads after a short reset that cuts an iteration

CUT_LENGTHS = (1, 2)
CUT_STEPS = ((H.SBD_STEP_CAPTURE, "capture"), (H.SBD_STEP_CORRELATE, "correlate"))
CUT_MEMORIES = (H.SBD_MEM_Z, H.SBD_MEM_ACC)
# Setup phase in the last reset cycle, the first cycle after it and the second
POSITIONS = ("last", "first", "second")
CUT_SETTLE = 16
CUT_INTO_STEP = 200
CUT_FAR_WORD = 1500


def cut_runs():
    return [(f"{name}{length}_{memory}_{position}", length, step, memory, position)
            for length in CUT_LENGTHS for step, name in CUT_STEPS for memory in CUT_MEMORIES
            for position in POSITIONS]


def cut_run(script, tag, length, step, memory, position):
    """An iteration cut by a reset in the step, then one MEM_DATA read placed after the reset.

    MEM_ADDR points at a far word of the memory before the start, so a read
    decoded in a one-cycle reset sees that memory. Otherwise the reset has
    cleared MEM_ADDR, and a read set up in the first cycle after it is of word 0
    of memory 0 for both memories. A read of memory 2 in the second cycle after
    the reset follows a MEM_ADDR write with its setup phase in the last reset
    cycle.
    """
    far = mem_addr(memory, CUT_FAR_WORD)
    # Transmit beats on the DAC again after the last reset, so the capture holds no zeros
    script.at(script.cycle + 2 * sm.DP_LAT)
    script.write(H.SBD_REG_SETTLE, CUT_SETTLE)
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_SINGLE | CHAIN << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
    script.write(H.SBD_REG_MEM_ADDR, far)
    script.read(H.SBD_REG_MEM_DATA)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_STEP_MASK, step, lc.STEP_TIMEOUT)
    script.at(script.cycle + CUT_INTO_STEP)
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "cut"))

    script.reset(length)
    if position == "last":
        script.cycle -= 1
    elif position == "second":
        if memory == H.SBD_MEM_Z:
            script.cycle += 1
        else:
            script.cycle -= 1
            script.write(H.SBD_REG_MEM_ADDR, mem_addr(memory))
    script.read_any(H.SBD_REG_MEM_DATA, label=(tag, "read"))
    script.read(H.SBD_REG_MEM_ADDR, label=(tag, "addr"))

    # The model cannot follow the buffers and accumulators of a cut iteration, so
    # the word is read again with the engine idle, and the far word beside it
    script.write(H.SBD_REG_MEM_ADDR, far)
    script.read(H.SBD_REG_MEM_DATA, label=(tag, "far_after"))
    script.write(H.SBD_REG_MEM_ADDR, mem_addr(memory))
    script.read(H.SBD_REG_MEM_DATA, label=(tag, "again"))
    script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "idle"))


def cut_script():
    script = Script()
    script.read(sm.REG_ID, MAX32, sm.BLOCK_ID)
    for run in cut_runs():
        cut_run(script, *run)
    return script


def check_cut(script):
    def analyse(groups, check, folder):
        reads = logged_reads(script, folder)
        for tag, length, step, memory, position in cut_runs():
            status, _ = reads[(tag, "cut")]
            check(f"{tag}/busy", status & H.SBD_SEQ_STATUS_BUSY
                  and status & H.SBD_SEQ_STATUS_STEP_MASK == step, f"SEQ_STATUS {status:08x}")
            idle, _ = reads[(tag, "idle")]
            check(f"{tag}/idle", not idle & H.SBD_SEQ_STATUS_BUSY, f"SEQ_STATUS {idle:08x}")

            data, slverr = reads[(tag, "read")]
            addr, _ = reads[(tag, "addr")]
            again, again_slverr = reads[(tag, "again")]
            far_after, _ = reads[(tag, "far_after")]
            if position != "second":
                check(f"{tag}/refused", slverr == 1 and data == 0,
                      f"pslverr {slverr}, prdata {data:08x}")
                check(f"{tag}/address", addr == 0, f"MEM_ADDR {addr:08x}")
                continue
            check(f"{tag}/address", addr == mem_addr(memory, 1), f"MEM_ADDR {addr:08x}")
            check(f"{tag}/again", again_slverr == 0, f"pslverr {again_slverr}")
            check(f"{tag}/word0", slverr == 0 and data == again,
                  f"pslverr {slverr}, read {data:08x}, word 0 read again {again:08x}")
            # A stale far word would pass unseen if it held the same value
            check(f"{tag}/far_differs", far_after != again,
                  f"far word {far_after:08x}, word 0 {again:08x}")

    return analyse


CASES = {
    "boundary_mem_read": (end_of_busy_script, check_end_of_busy),
    "boundary_init_bypass": (init_bypass_script, check_init_bypass),
    "boundary_mem_reset": (lambda: mem_reset_script(False), check_mem_reset),
    "boundary_mem_reset_busy": (lambda: mem_reset_script(True), check_mem_reset),
    "boundary_mem_reset_cut": (cut_script, check_cut),
}


if __name__ == "__main__":
    sys.exit(lc.main(__doc__, CASES, run_case))
