#!/usr/bin/env python3
"""Seeded random soak of the closed loop: engine commands at random times beside software chains."""
import os
import sys

import numpy as np

import loop
import loop_cases as lc
import loop_irq as li
from cases_header import load_header
from cases_soak import Soak, REGISTER_MIX, chain_reg, reg
from cases_stream import Program

sm = loop.sm
wf = loop.wf
H = load_header()
MAX32 = 0xFFFFFFFF
DISCARD_NAMES = "/".join(name.upper() for name in li.DISCARDS)
PERIOD = loop.PERIOD

# Iteration bound: the 250,000-cycle total of the adaptation description at
# the reset SETTLE, RETRY and REFINE, plus one capture, hold-off and quiet
# wait for every extra try of the main capture and of both verify captures.
# REFINE stays at or below its reset value, so its budget holds.
ITER_TARGET = 250_000
MAIN_BEATS = 2731
VERIFY_BEATS = 1454
QUIET = 18 + 16
INIT_BOUND = 2 * 2000 + 256 + 300 + 2 * QUIET
POLL = 4096
DUMP_LENGTH = 12_000
STATUS_IDLE = H.SBD_SEQ_STATUS_BUSY | H.SBD_SEQ_STATUS_STOP | H.SBD_SEQ_STATUS_STEP_MASK
REFUSED_MEMORIES = (H.SBD_MEM_Z, H.SBD_MEM_Y, H.SBD_MEM_ACC, H.SBD_MEM_PENDING,
                    H.SBD_MEM_SOLUTION)
ENGINE_BASE, ENGINE_END = 0x040, 0x0E0

# Software chains do everything the top-level soak does but reset, which the epochs
# place, and pulse edits. Every pulse version the generators play costs the model a
# convolution over the whole segment, which a million-cycle segment cannot afford.
LOOP_MIX = {name: weight for name, weight in REGISTER_MIX.items()
            if name not in ("reset", "pulse")}


def iteration_bound(settle, tries, holdoff):
    tries = max(tries, 1)
    extra = max(settle - H.SBD_RST_SETTLE, 0) * 2
    extra += (tries - 1) * (2 + holdoff + MAIN_BEATS + QUIET)
    extra += 2 * (tries - 1) * (2 + holdoff + VERIFY_BEATS + QUIET)
    return ITER_TARGET + extra


class Slots(Program):
    """APB program whose cursor steps around the cycles the engine commands hold."""

    def __init__(self, cycle=2):
        super().__init__(cycle)
        self.held = set()
        self.tbl_gain = 0

    def next_free(self):
        while any(cycle in self.held for cycle in (self.cycle - 1, self.cycle, self.cycle + 1)):
            self.cycle += 1
        return self.cycle

    def write(self, addr, data, strb=None):
        self.next_free()
        super().write(addr, data, strb)

    def read(self, addr, mask=None):
        self.next_free()
        super().read(addr, mask)


class Engine:
    """Engine commands at fixed cycles, each with the answer the rules give."""

    def __init__(self):
        self.cmds = []
        self.labels = []

    def write(self, cycle, addr, data, err=False, label=None):
        self.cmds.append(("W", cycle, addr, data & MAX32, err))
        self.labels.append(label)

    def read(self, cycle, addr, mask=0, value=0, err=False, label=None):
        self.cmds.append(("R", cycle, addr, value, mask, err))
        self.labels.append(label)

    def write_any(self, cycle, addr, data, label=None):
        """A write whose answer the bench logs rather than compares."""
        self.cmds.append(("WANY", cycle, addr, data & MAX32))
        self.labels.append(label)


class LoopSoak:
    def __init__(self, seed, epochs, engine_chains, stop_only=False):
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.epochs = epochs
        self.engine_chains = list(engine_chains)
        self.software = [k for k in range(sm.CHAINS) if k not in engine_chains]
        self.stop_only = stop_only
        self.program = Slots()
        self.soak = Soak(seed + 1, 0, LOOP_MIX, program=self.program, software=self.software,
                         engine=False)
        self.engine = Engine()
        # Software actions on the engine chains draw from their own generator
        self.side = np.random.default_rng(seed + 2)
        self.resets = []
        self.dumps = []
        self.plan = []
        self.side_actions = []
        self.commits = []
        self.fresh = True

    def hold(self, cycle):
        self.program.held.add(cycle)
        return cycle

    # Setup, all at the program cursor before any engine command

    def prepare_engine_chain(self, chain):
        """Coefficients, their tables in both banks through late commits, then bypass off."""
        coef = lc.coefficients(lc.RESET_TAPS, self.seed + chain)
        gains, slopes = lc.chain_tables(coef, lc.RESET_TAPS, 0)
        words = lc.coefficient_words(coef)
        soak = self.soak
        cycle = self.program.next_free()
        for position, word in enumerate([(chain << 20) | (H.SBD_MEM_COEF << 16)] + words):
            addr = H.SBD_REG_MEM_ADDR if position == 0 else H.SBD_REG_MEM_DATA
            self.engine.write(self.hold(cycle + 2 * position), addr, word)
        self.program.at(cycle + 2 * len(words) + 4)
        state = soak.chains[chain]
        for _ in range(2):
            soak.set_tbl_addr(chain << H.SBD_TBL_ADDR_CHAIN_SHIFT)
            for table in range(8):
                for entry in range(64):
                    soak.table_entry(chain, gains[table, entry], slopes[table, entry])
            soak.act_commit_now(chain)
            self.program.at(self.program.cycle + 8)
        soak.write(chain_reg(chain, "ACT_CTRL"), 0)
        state.act = 0

    def setup(self):
        soak = self.soak
        soak.read(reg("ID"))
        pulse = wf.cfr_pulse()
        for chain in self.engine_chains:
            soak.pulse[chain] = pulse
            soak.load_pulse(chain)
            soak.write(chain_reg(chain, "CFR_THR1"), loop.THRESHOLD)
            soak.write(chain_reg(chain, "CFR_THR2"), loop.THRESHOLD)
            soak.write(chain_reg(chain, "CFR_CTRL"), (loop.CFR_WINDOW - 1) << 4)
            soak.write(chain_reg(chain, "CFR_CTRL"), (loop.CFR_WINDOW - 1) << 4 | 3)
        soak.start()
        for chain in self.engine_chains:
            self.prepare_engine_chain(chain)

    # Epochs

    def settings(self, cycle):
        """Random engine settings, and the bound they give."""
        settle = int(self.rng.choice([64, 200, 512]))
        tries = int(self.rng.integers(0, 5))
        holdoff = int(self.rng.choice([16, 300, 1024]))
        refine = int(self.rng.integers(0, H.SBD_RST_REFINE + 1))
        values = ((H.SBD_REG_SETTLE, settle), (H.SBD_REG_RETRY, holdoff << 16 | tries),
                  (H.SBD_REG_REFINE, refine), (H.SBD_REG_ALIGN_RATIO, lc.ALIGN_RATIO),
                  (H.SBD_REG_LOADING, lc.LOADING))
        for position, (addr, value) in enumerate(values):
            self.engine.write(self.hold(cycle + 2 * position), addr, value)
            self.engine.read(self.hold(cycle + 2 * (position + len(values))), addr, MAX32, value)
        return cycle + 4 * len(values), iteration_bound(settle, tries, holdoff), max(tries, 1)

    def refused_while_busy(self, cycle, chain):
        """Accesses that a busy engine refuses, all within the first settle of the start."""
        e = self.engine
        e.write(self.hold(cycle), H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START, err=True)
        e.write(self.hold(cycle + 2), H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_INIT, err=True)
        e.write(self.hold(cycle + 4), H.SBD_REG_SEQ_CTRL, 3 | chain << 4, err=True)
        memory = int(self.rng.choice(REFUSED_MEMORIES))
        word = int(self.rng.integers(0, 64))
        addr = chain << 20 | memory << 16 | word
        e.write(self.hold(cycle + 6), H.SBD_REG_MEM_ADDR, addr)
        e.read(self.hold(cycle + 8), H.SBD_REG_MEM_DATA, MAX32, 0, err=True)
        e.read(self.hold(cycle + 10), H.SBD_REG_MEM_ADDR, MAX32, addr)
        return cycle + 12

    def epoch(self, index, start):
        """One engine operation from start, and the cycle the next epoch may begin."""
        e = self.engine
        rng = self.rng
        tag = f"epoch{index}"
        kinds = ("single", "single_stop", "continuous", "init", "reset", "init_stop")
        kind = kinds[int(rng.integers(1 if self.stop_only else 0, len(kinds)))]
        chain = int(rng.choice(self.engine_chains))
        mask = sum(1 << k for k in self.engine_chains if rng.random() < 0.7) or 1 << chain

        cycle, bound, tries = self.settings(start)

        # A software commit on the chain, pending when the operation starts. Whether
        # it is taken depends on how the last iteration ended, which the script cannot
        # know, so the bench logs the answer and check_commits judges it from the reads.
        if self.side.random() < 0.5:
            ahead = int(self.side.integers(0, 400))
            commit = cycle + 8
            point = commit - self.soak.segment + 1 + ahead
            e.read(self.hold(cycle), H.SBD_REG_SEQ_STATUS, label=(tag, "commit_engine"))
            e.read(self.hold(cycle + 2), chain_reg(chain, "ACT_CTRL"), label=(tag, "commit_control"))
            e.read(self.hold(cycle + 4), chain_reg(chain, "ACT_STATUS"), label=(tag, "commit_before"))
            e.write(self.hold(cycle + 6), chain_reg(chain, "COMMIT_BEAT"), point)
            e.write_any(self.hold(commit), chain_reg(chain, "COMMIT"), int(self.side.integers(0, 3)),
                        label=(tag, "commit"))
            e.read(self.hold(cycle + 10), chain_reg(chain, "ACT_STATUS"), label=(tag, "commit_after"))
            self.side_actions.append((tag, "commit", ahead))
            self.commits.append(dict(tag=tag, chain=chain, fresh=self.fresh))
            cycle += 8
        cycle += 4
        e.write(self.hold(cycle), H.SBD_REG_IRQ_STATUS, li.ENGINE)
        e.read(self.hold(cycle + 2), H.SBD_REG_SEQ_STATUS, STATUS_IDLE, 0, label=(tag, "before"))
        e.write(self.hold(cycle + 4), H.SBD_REG_SEQ_CMD,
                H.SBD_SEQ_CMD_START | H.SBD_SEQ_CMD_INIT, err=True)
        if kind.startswith("init"):
            control = chain << 4
            command = H.SBD_SEQ_CMD_INIT
            bound = INIT_BOUND
        elif kind == "continuous":
            control = H.SBD_SEQ_MODE_CONTINUOUS | mask << 8 | int(rng.integers(0, 16)) << 12
            command = H.SBD_SEQ_CMD_START
        else:
            control = H.SBD_SEQ_MODE_SINGLE | chain << 4 | int(rng.integers(0, 16)) << 12
            command = H.SBD_SEQ_CMD_START
        e.write(self.hold(cycle + 6), H.SBD_REG_SEQ_CTRL, control)
        go = self.hold(cycle + 8)
        e.write(go, H.SBD_REG_SEQ_CMD, command, label=(tag, "start"))
        last = go
        early = kind in ("single_stop", "init_stop") and rng.random() < 0.4
        if not early:
            self.refused_while_busy(go + 8, chain)
        if kind in ("single_stop", "continuous", "init_stop"):
            span = INIT_BOUND if kind == "init_stop" else bound
            # An early stop lands in the first cycles of the operation, where
            # the refused commands would no longer be certain to meet a busy engine
            stop = go + (2 + int(rng.integers(0, 18)) if early else 20 + int(rng.integers(0, span)))
            e.write(self.hold(stop), H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_STOP, label=(tag, "stop"))
            last = stop
        # Bypass set on an engine chain in the middle of the operation, always accepted
        if self.side.random() < 0.2:
            at = self.free_cycle(go + 20 + int(self.side.integers(0, max(last - go, 1000))))
            bypass_chain = int(self.side.choice(self.engine_chains))
            e.write(self.hold(at), chain_reg(bypass_chain, "ACT_CTRL"), H.SBD_ACT_CTRL_BYPASS)
            self.side_actions.append((tag, "bypass", at - go))

        reset = None
        if kind == "reset":
            reset = go + 20 + int(rng.integers(0, bound))
            last = reset

        # Progress polls, logged, and the idle check at the bound
        end = last + bound if reset is None else reset
        interval = POLL // 16 if kind.startswith("init") else POLL
        for poll in range(go + interval, end, interval):
            self.free_read(poll, H.SBD_REG_SEQ_STATUS, label=(tag, "poll"))
        if reset is None:
            check = self.free_cycle(end)
            e.read(self.hold(check), H.SBD_REG_SEQ_STATUS, STATUS_IDLE, 0, label=(tag, "idle"))
            results = check + 2
            for name, addr in (("irq", H.SBD_REG_IRQ_STATUS), ("iter_cycles", H.SBD_REG_ITER_CYCLES),
                               ("status", H.SBD_REG_SEQ_STATUS)):
                e.read(self.hold(results), addr, label=(tag, name))
                results += 2
            for position, addr in enumerate(li.DISCARDS.values()):
                e.read(self.hold(results), addr, label=(tag, f"discard{position}"))
                results += 2
            cleared = int(rng.integers(0, 32)) << 16
            e.write(self.hold(results), H.SBD_REG_IRQ_STATUS, cleared, label=(tag, "clear"))
            e.read(self.hold(results + 2), H.SBD_REG_IRQ_STATUS, label=(tag, "irq_after"))
            end = results + 4
        self.plan.append(dict(tag=tag, kind=kind, chain=chain, mask=mask, go=go, last=last,
                              bound=bound, tries=tries, cleared=0 if reset else cleared,
                              reset=reset is not None))

        # Software chains meanwhile, with a dump of their output
        self.program.at(start)
        dump = start + int(rng.integers(0, max(end - start - DUMP_LENGTH, 1)))
        self.dumps.append((dump, DUMP_LENGTH))
        end = max(end, dump + DUMP_LENGTH)
        self.soak.fill(end - 3000)
        self.program.at(end)

        # A short reset ends some epochs, and the reset kind in the middle of the iteration
        if reset is not None or rng.random() < 0.4:
            self.plan[-1]["reset"] = True
            at = reset if reset is not None else self.program.cycle + 4
            self.program.at(at + 2)
            return self.reset(at, tag)
        self.fresh = False
        return max(self.program.cycle, end) + 4

    def free_cycle(self, cycle):
        while any(c in self.program.held for c in (cycle - 1, cycle, cycle + 1)):
            cycle += 1
        return cycle

    def free_read(self, cycle, addr, label):
        self.engine.read(self.hold(self.free_cycle(cycle)), addr, label=label)

    def reset(self, at, tag):
        """A short reset, the engine reads in the first cycle after it, and the chains set up again."""
        length = int(self.rng.integers(1, 9))
        self.resets.append((at, length))
        # The software filler must not place a command inside the reset
        self.program.cmds = [c for c in self.program.cmds if c[1] < at - 1]
        self.engine.cmds, self.engine.labels = map(list, zip(*[
            (c, label) for c, label in zip(self.engine.cmds, self.engine.labels)
            if c[1] < at - 1])) if self.engine.cmds else ([], [])
        self.soak.reset_at(at, length)
        first = at + length + 1
        self.program.cycle = first + 6
        e = self.engine
        e.read(self.hold(first), H.SBD_REG_SEQ_STATUS, MAX32, 0, label=(tag, "after_reset"))
        e.read(self.hold(first + 2), H.SBD_REG_SEQ_CTRL, MAX32, 0)
        e.read(self.hold(first + 4), H.SBD_REG_SETTLE, MAX32, H.SBD_RST_SETTLE)
        self.soak.read(reg("IRQ_STATUS"))
        for chain in self.engine_chains:
            self.soak.load_pulse(chain)
            self.soak.write(chain_reg(chain, "CFR_THR1"), loop.THRESHOLD)
            self.soak.write(chain_reg(chain, "CFR_THR2"), loop.THRESHOLD)
            self.soak.write(chain_reg(chain, "CFR_CTRL"), (loop.CFR_WINDOW - 1) << 4)
            self.soak.write(chain_reg(chain, "CFR_CTRL"), (loop.CFR_WINDOW - 1) << 4 | 3)
            self.prepare_engine_chain(chain)
        self.fresh = True
        return self.program.cycle + 4

    def build(self):
        self.setup()
        start = self.program.cycle + 4
        for index in range(self.epochs):
            start = self.epoch(index, start)
        self.program.at(start)
        self.soak.closing()
        return self.program.cycle + 2

    # Commands in cycle order, for the model and for the bench

    def merged(self):
        rows = [(c[1], 0, c, True, None) for c in self.program.cmds]
        rows += [(c[1], 1, c, False, label) for c, label in zip(self.engine.cmds, self.engine.labels)]
        rows += [(at, -1, ("RST", at, length), True, None) for at, length in self.resets]
        rows.sort(key=lambda row: (row[0], row[1]))
        return rows


# Stimulus, one period per chain played in a loop

def stimuli(soak):
    valid, data = soak.soak.traffic(PERIOD)
    out = {}
    for chain in range(sm.CHAINS):
        if chain in soak.software:
            out[chain] = (data[:, chain], valid[:, chain])
        else:
            beats, on = loop.stimulus(chain)
            # About one capture in five meets a gap or a hole and is retried
            holes = soak.rng.random(PERIOD) < 0.00002
            gaps = (np.arange(PERIOD) % 30_000) >= 28_500
            out[chain] = (beats, on & ~holes & ~gaps)
    return out


def model_segments(rows, stims, cycles):
    """The transmit model over every reset segment, carrying the RAMs across resets.

    Engine commands are left out, and so is the datapath of the engine chains,
    which the model cannot follow once the engine has written their tables.
    """
    model = sm.SbdModel()
    rams = sm._Rams()
    answers = {}
    dac = {}
    segments = []
    start, cmds = 0, []
    for cycle, _, command, modelled, _ in rows:
        if command[0] == "RST":
            segments.append((start, cycle, cmds))
            start, cmds = cycle + command[2], []
        elif modelled:
            cmds.append(command)
    segments.append((start, cycles, cmds))
    for start, end, cmds in segments:
        length = end - start
        positions = np.arange(start, end) % PERIOD
        valid = np.zeros((length, sm.CHAINS), bool)
        data = np.zeros((length, sm.CHAINS, 3, 2), np.int64)
        for chain in range(sm.CHAINS):
            beats, on = stims[chain]
            valid[:, chain] = on[positions]
            data[:, chain] = beats[positions]
        valid[0] = False
        xin = np.where(valid[:, :, None, None], data, 0)
        seg = sm._Segment(start, length, list(enumerate(cmds)), valid, xin, rams)
        model._settle(seg)
        rams = seg.rams
        for index, command in enumerate(cmds):
            answers[id(command)] = seg.resp[index]
        dac[start] = (seg.dac, seg.dac_valid)
    return answers, dac


def script_text(rows, answers, software):
    lines = []
    status_mask = sum(0x1111 << k for k in software)
    for cycle, _, command, modelled, _ in rows:
        kind = command[0]
        if kind == "RST":
            lines.append(f"RST {cycle} {command[2]}")
        elif modelled:
            rdata, slverr = answers[id(command)]
            if kind == "W":
                strb = command[4] if len(command) > 4 else 0xF
                lines.append(f"W {cycle} {command[2]:04x} {command[3]:08x} {strb:x} {int(slverr)}")
            else:
                mask = command[3] if len(command) > 3 else MAX32
                if command[2] & 0xFFFC == H.SBD_REG_IRQ_STATUS:
                    mask &= status_mask
                if rdata is None:
                    rdata, mask = 0, 0
                lines.append(f"R {cycle} {command[2]:04x} {int(rdata) & MAX32:08x} {mask:08x} "
                             f"{int(slverr)}")
        elif kind == "WANY":
            lines.append(f"WANY {cycle} {command[2]:04x} {command[3]:08x} f")
        elif kind == "W":
            lines.append(f"W {cycle} {command[2]:04x} {command[3]:08x} f {int(command[4])}")
        else:
            lines.append(f"R {cycle} {command[2]:04x} {command[3]:08x} {command[4]:08x} "
                         f"{int(command[5])}")
    return "\n".join(lines) + "\n"


# Checks after the run

def engine_reads(folder, rows):
    """Logged engine reads by label, in the order of the script."""
    log = loop.read_log(folder)
    reads = [row for row in rows if row[2][0] == "R"]
    if len(log) != len(reads):
        return None
    found = {}
    for (cycle, _, command, modelled, label), (seen, addr, data, _) in zip(reads, log):
        if label is not None:
            found.setdefault(label[0], {}).setdefault(label[1], []).append((seen, data))
    return found


def check_epochs(soak, found, check):
    discarded = 0
    for plan in soak.plan:
        tag = plan["tag"]
        reads = found.get(tag, {})
        polls = reads.get("poll", [])
        busy = [cycle for cycle, data in polls if data & H.SBD_SEQ_STATUS_BUSY]
        ended = polls[len(busy)][0] if len(busy) < len(polls) else None
        text = f"{plan['kind']} chain {plan['chain']} mask {plan['mask']:x}"
        if plan["kind"] == "reset":
            after = reads.get("after_reset", [(0, -1)])[0][1]
            check(f"{tag}/reset_idle", after == 0, f"{text}, SEQ_STATUS {after:08x}")
            discarded = 0
            continue
        discards = [reads[f"discard{k}"][0][1] for k in range(len(li.DISCARDS))]
        new = sum(discards) - discarded
        discarded = 0 if plan["reset"] else sum(discards)
        irq = reads["irq"][0][1]
        after = reads["irq_after"][0][1]
        cycles = reads["iter_cycles"][0][1]
        since = "the stop" if plan["last"] != plan["go"] else "the start"
        if ended is None:
            idle = "busy at every poll"
        elif ended < plan["last"]:
            idle = "idle before the stop"
        else:
            idle = f"idle at the poll {ended - plan['last']} cycles after {since}"
        print(f"  {tag}: {text}, bound {plan['bound']}, {idle}, "
              f"{li.names(irq & li.ENGINE) or 'no event'}, ITER_CYCLES {cycles}, "
              f"{new} new discards ({DISCARD_NAMES} now {discards})")
        # A chain is skipped only after every try of a capture was discarded
        if irq & H.SBD_IRQ_SKIPPED:
            check(f"{tag}/skip_tries", new >= plan["tries"],
                  f"{new} discards for {plan['tries']} tries")
        expected = (irq & li.ENGINE) & ~plan["cleared"]
        check(f"{tag}/w1c", after & li.ENGINE == expected,
              f"IRQ_STATUS {irq:08x}, cleared {plan['cleared']:08x}, then {after:08x}")
        if plan["kind"] == "single":
            raised = irq & li.ENGINE != 0
            check(f"{tag}/event", raised, "" if raised else "no engine status bit")
        if plan["kind"] == "init":
            check(f"{tag}/init_quiet", irq & (li.ENGINE & ~H.SBD_IRQ_ITER_DONE) == 0,
                  li.names(irq & li.ENGINE))
        if irq & H.SBD_IRQ_ITER_DONE and not plan["kind"].startswith("init"):
            check(f"{tag}/iter_cycles", 0 < cycles <= plan["bound"], f"ITER_CYCLES {cycles}")


def read_answers(folder, rows):
    """Logged answers of the WANY writes by label, or None when the log does not match."""
    wanted = [row for row in rows if row[2][0] == "WANY"]
    path = os.path.join(folder, "answers.txt")
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        logged = [line.split() for line in handle if line.strip()]
    if len(logged) != len(wanted):
        return None
    found = {}
    for (cycle, _, command, _, label), fields in zip(wanted, logged):
        if len(fields) != 4 or int(fields[1]) != cycle or int(fields[2], 16) != command[2]:
            return None
        found[label] = int(fields[3])
    return found


def check_commits(soak, found, answers, check):
    """The software COMMIT on an engine chain against the rule of the interface description."""
    refused_shadow = 0
    for commit in soak.commits:
        tag, chain = commit["tag"], commit["chain"]
        reads = found.get(tag, {})
        name = f"{tag}/commit"
        try:
            engine = reads["commit_engine"][0][1]
            control = reads["commit_control"][0][1]
            before = reads["commit_before"][0][1]
            after = reads["commit_after"][0][1]
        except (KeyError, IndexError):
            check(name, False, "reads around the commit missing")
            continue
        answer = answers.get((tag, "commit"))
        if answer is None:
            check(name, False, "answer missing")
            continue
        if engine & (H.SBD_SEQ_STATUS_BUSY | H.SBD_SEQ_STATUS_STEP_MASK):
            check(name, False, f"engine not idle before the commit (SEQ_STATUS {engine:08x}), "
                               "so the answer is undecided")
            continue

        bypass = control & H.SBD_ACT_CTRL_BYPASS
        active = before & 1
        pending = before >> 1 & 1
        shadow_loaded = before >> (3 - active) & 1
        unloaded = not bypass and not shadow_loaded
        refuse = bool(pending or unloaded)
        refused_shadow += int(unloaded and not pending)
        text = (f"chain {chain}, ACT_CTRL {control:08x}, ACT_STATUS {before:x}, "
                f"expected {'pslverr' if refuse else 'taken'}, observed "
                f"{'pslverr' if answer else 'taken'}")
        print(f"  {tag}: commit on chain {chain}, ACT_CTRL {control:x}, ACT_STATUS {before:x}, "
              f"{'refused' if answer else 'taken'}")
        check(name, bool(answer) == refuse, text)

        # Reset clears the bank flags and the setup loads and commits both banks
        if commit["fresh"]:
            check(f"{tag}/commit_setup", before == 0xC and not bypass,
                  f"ACT_STATUS {before:x}, ACT_CTRL {control:08x} after the setup of chain {chain}")

        # A commit changes no bank flag, and a taken one is pending in the next access
        check(f"{tag}/commit_flags", after & 0xC == before & 0xC,
              f"ACT_STATUS {before:x} before, {after:x} after")
        if not pending:
            check(f"{tag}/commit_pending", bool(after & 2) == (not answer),
                  f"{'refused' if answer else 'taken'}, ACT_STATUS {after:x} after")
    return refused_shadow


def check_dumps(soak, folder, dac, check):
    windows = loop.read_dumps(folder)
    check("dump_windows", len(windows) == len(soak.dumps) and all(w["complete"] for w in windows),
          f"{len(windows)} of {len(soak.dumps)}")
    starts = sorted(dac)
    for window in windows:
        begin = window["start"]
        segment = max(s for s in starts if s <= begin)
        model_dac, model_valid = dac[segment]
        for chain, (valid, beats, _) in window["chains"].items():
            first = begin - segment
            count = min(len(valid), len(model_valid) - first)
            want_valid = model_valid[first:first + count, chain]
            want = model_dac[first:first + count, chain]
            bad = np.nonzero((valid[:count] != want_valid)
                             | np.any(beats[:count] != want, axis=(1, 2)))[0]
            detail = ""
            if len(bad):
                cycle = begin + int(bad[0])
                detail = (f"{len(bad)} of {count} beats differ, first at cycle {cycle}: "
                          f"exp {int(want_valid[bad[0]])} {want[bad[0]].tolist()} "
                          f"obs {int(valid[bad[0]])} {beats[bad[0]].tolist()}")
            check(f"dump{begin}/chain{chain}", not len(bad), detail)


def run_soak(binary, name, seed, epochs, engine_chains, stop_only=False, least_refused=0):
    soak = LoopSoak(seed, epochs, engine_chains, stop_only)
    cycles = soak.build()
    rows = soak.merged()
    bus = [row[0] for row in rows if row[2][0] != "RST"]
    close = [cycle for cycle, after in zip(bus, bus[1:]) if after - cycle < 2]
    if close:
        raise ValueError(f"APB commands closer than two cycles at {close[:5]}")
    stims = stimuli(soak)
    answers, dac = model_segments(rows, stims, cycles)
    print(f"{name}: seed {seed}, {cycles} cycles, {len(rows)} commands, engine chains "
          f"{soak.engine_chains}, {len(soak.resets)} resets")
    for tag, action, value in soak.side_actions:
        if action == "commit":
            print(f"  {tag}: software commit on an engine chain, point {value} beats on")
        else:
            print(f"  {tag}: bypass set on an engine chain {value} cycles after the start")

    folder = os.path.join(loop.BUILD, "cases", name)
    os.makedirs(folder, exist_ok=True)
    for chain in range(sm.CHAINS):
        loop.write_stimulus(folder, chain, *stims[chain])
    text = script_text(rows, answers, soak.software)
    lines = text.splitlines()
    position = 0
    dumps = sorted(soak.dumps)
    merged = []
    for line in lines:
        cycle = int(line.split()[1])
        # A dump at the head of the script holds back the setup phase of the next access
        while position < len(dumps) and dumps[position][0] < cycle:
            merged.append(f"DUMP {dumps[position][0]} {dumps[position][1]} "
                          f"{sum(1 << k for k in soak.software):x}")
            position += 1
        merged.append(line)
    with open(os.path.join(folder, "cmds.txt"), "w") as handle:
        handle.write("\n".join(merged) + "\n")
    with open(os.path.join(folder, "meta.txt"), "w") as handle:
        handle.write(f"cycles {cycles}\nwatchdog {cycles}\n")

    verdict, elapsed = loop.simulate(binary, folder, name, lc.QUIET_RECEIVER)
    print(f"{name}: {verdict} ({elapsed:.0f} s)")
    check = loop.Checks()
    check("simulation", verdict.startswith("PASS"), verdict)
    try:
        check("shadow_refusals", True, soak.soak.shadow_check(answers.get))
    except AssertionError as error:
        check("shadow_refusals", False, str(error))
    found = engine_reads(folder, rows)
    check("read_log", found is not None, "" if found is not None else "reads missing")
    answers = read_answers(folder, rows)
    check("answer_log", answers is not None, "" if answers is not None else "answers missing")
    if found is not None and answers is not None:
        try:
            refused = check_commits(soak, found, answers, check)
            print(f"{name}: {refused} of {len(soak.commits)} commits on engine chains refused "
                  "for a shadow bank not loaded")
            # A seed chosen for this refusal must keep meeting it
            check("commit_refusals", refused >= least_refused,
                  f"{refused} refused, at least {least_refused} wanted")
        except lc.ANALYSIS_ERRORS as error:
            check("commit_analysis", False, f"{type(error).__name__}: {error}")
    if found is not None:
        try:
            check_epochs(soak, found, check)
            check_dumps(soak, folder, dac, check)
        except lc.ANALYSIS_ERRORS as error:
            check("analysis", False, f"{type(error).__name__}: {error}")
    return check.failed


CASES = {
    "soak_loop_3308": dict(seed=3308, epochs=5, engine_chains=(0,)),
    "soak_loop_6007": dict(seed=6007, epochs=5, engine_chains=(1, 2), stop_only=True),
    "soak_loop_1065": dict(seed=1065, epochs=5, engine_chains=(3,), least_refused=1),
    "soak_loop_2068": dict(seed=2068, epochs=5, engine_chains=(0, 3), stop_only=True,
                           least_refused=1),
}


def main():
    parser = loop.case_arguments(lc.argparse.ArgumentParser(description=__doc__), CASES)
    names = loop.chosen(parser.parse_args(), CASES)
    return loop.run_cases(names, lambda binary, name: run_soak(binary, name, **CASES[name]))


if __name__ == "__main__":
    sys.exit(main())
