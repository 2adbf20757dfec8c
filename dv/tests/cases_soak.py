"""Seeded random soak of the transmit datapath and the register map, compared with the model."""
import numpy as np

import sbd_model as sm
import sbd_waveform as wf
from cases_header import load_header
from cases_stream import CHAINS, LANES, Program

H = load_header()
MAX32 = 0xFFFFFFFF
TABLES = 8
ENTRIES = 64
DRAIN = sm.DP_LAT + 20
NEVER = -(1 << 40)

# A stage's threshold, gain and window may change once its blocks have left
# the search, 40 cycles after the disable. We keep a few cycles more.
SETTLED = 48

ENGINE_RW = ("SETTLE", "RETRY", "CLIP_MAX", "LOW_POWER", "ALIGN_RATIO", "LOADING", "MU",
             "REFINE", "REFINE_THRESHOLD", "VERIFY_MARGIN", "COMMIT_LEAD", "STEADY_RHO",
             "MEM_ADDR")
ENGINE_RO = ("SEQ_STATUS", "ALIGN_DELAY", "GAIN_I", "GAIN_Q", "DC_I", "DC_Q", "RECIP_I",
             "RECIP_Q", "RECIP_SHIFT", "ITER_CYCLES", "UNREFINED_ERR")
DISCARDS = ("DISCARD_TDD", "DISCARD_OBS", "DISCARD_CLIP", "DISCARD_LOWPWR", "DISCARD_UNSTEADY")
CHAIN_RW = ("CFR_CTRL", "CFR_THR1", "CFR_THR2", "CFR_GAIN1", "CFR_GAIN2", "ACT_CTRL",
            "ACT_TAPS", "COMMIT_BEAT", "GAIN_LIMIT")
CHAIN_ALL = CHAIN_RW + ("CFR_DROP1", "CFR_DROP2", "CFR_RESID", "ACT_STATUS", "COMMIT")
UNMAPPED = (0x01C, 0x028, 0x02C, 0x030, 0x038, 0x03C, 0x0CC, 0x0D8,
            0x0E0, 0x0FC, 0x500, 0x504, 0x7FC, 0x1000, 0x8000, 0xFFFC)
UNMAPPED_CHAIN = (0x38, 0x3C, 0x40, 0x80, 0xFC)


def reg(name):
    return getattr(H, "SBD_REG_" + name)


def chain_reg(chain, name):
    return H.SBD_CHAIN_REG(chain, reg(name))


class ChainState:
    """What the generator expects of one chain, used only to keep the stimulus legal."""

    def __init__(self):
        self.known = np.zeros((2, TABLES, ENTRIES), bool)
        self.clear()

    def clear(self):
        self.ctrl = 0
        self.disabled = [NEVER, NEVER]
        self.act = H.SBD_RST_ACT_CTRL
        self.active = 0
        self.loaded = [False, False]
        self.pending_until = NEVER
        self.flip_at = None

    def bank(self, now):
        if self.flip_at is not None and now >= self.flip_at:
            self.active ^= 1
            self.flip_at = None
        return self.active

    def pending(self, now):
        return now <= self.pending_until

    def settled(self, stage, now):
        return not self.ctrl & (1 << stage) and now - self.disabled[stage] >= SETTLED


class Soak:
    def __init__(self, seed, length, weights, bounded=None, resets=True, program=None,
                 software=range(CHAINS), engine=True):
        self.rng = np.random.default_rng(seed)
        self.length = length
        self.weights = weights
        self.bounded = bounded
        self.resets = resets
        self.program = program or Program(cycle=2)
        self.software = list(software)
        # With the engine running, its registers and interrupt bits are left alone
        self.engine = engine
        self.irq_clear = MAX32 if engine else 0xFFFF
        self.segment = 0
        self.chains = [ChainState() for _ in range(CHAINS)]
        self.tbl_addr = 0
        self.tbl_gain = 0
        self.rms = self.rng.uniform(0.12, 0.3, CHAINS)
        self.pulse = [self.random_pulse() for _ in range(CHAINS)]
        self.bound_off = []
        self.bound_thr = None
        self.intended_errors = 0
        # Commands refused only because the shadow bank is not loaded
        self.shadow_refused = {"commit": [], "bypass_clear": []}

    # Commands

    @property
    def now(self):
        """Beat count in the access cycle of the next command."""
        free = getattr(self.program, "next_free", None)
        return (free() if free else self.program.cycle) - self.segment

    def write(self, addr, data, strb=None, refused=False, shadow=None):
        self.intended_errors += refused
        cycle = self.now
        self.program.write(addr, data, strb)
        if shadow:
            self.shadow_refused[shadow].append(self.program.cmds[-1])
        return cycle

    def read(self, addr):
        self.program.read(addr)

    def pick(self, items):
        return items[int(self.rng.integers(len(items)))]

    def chance(self, p):
        return self.rng.random() < p

    # Pulses and tables

    def random_pulse(self):
        angle = self.rng.uniform(0, 2 * np.pi)
        base = wf.cfr_pulse(bandwidth=self.rng.uniform(60e6, 110e6))[:, 0]
        pulse = np.stack([np.round(base * np.cos(angle)), np.round(base * np.sin(angle))], -1)
        return pulse.astype(np.int64)

    def load_pulse(self, chain):
        self.write(reg("PULSE_ADDR"), chain << H.SBD_PULSE_ADDR_CHAIN_SHIFT)
        for tap in self.pulse[chain]:
            self.write(reg("PULSE_DATA"), wf.pack_iq(*tap))

    def random_tables(self):
        """Gains held over groups of eight entries and random slopes, so fewer gain writes."""
        gains = np.zeros((TABLES, ENTRIES, 2), np.int64)
        strength = self.pick((0.05, 0.1, 0.3))
        for table in range(TABLES):
            level = self.rng.normal(0, strength * (1 if table == 0 else 0.25), (ENTRIES // 8, 2))
            gains[table] = np.repeat(np.round(level * 16384), 8, axis=0)
        gains[0, :, 0] += 16384 if not self.chance(0.2) else 26000
        slopes = self.rng.integers(-300, 301, (TABLES, ENTRIES, 2))
        return np.clip(gains, -32768, 32767), slopes

    def table_entry(self, chain, gain, slope):
        """One TBL_GAIN and TBL_SLOPE pair at the current TBL_ADDR."""
        state = self.chains[chain]
        word = wf.pack_iq(*gain)
        if word != self.tbl_gain:
            self.write(reg("TBL_GAIN"), word)
            self.tbl_gain = word
        now = self.now
        refused = state.pending(now)
        self.write(reg("TBL_SLOPE"), wf.pack_iq(*slope), refused=refused)
        if not refused:
            bank = 1 - state.bank(now)
            table, entry = (self.tbl_addr >> 6) & 7, self.tbl_addr & 63
            state.known[bank, table, entry] = True
            state.loaded[bank] = True
            self.tbl_addr = (self.tbl_addr & 0x3000) | ((self.tbl_addr + 1) & 0x1FF)

    def set_tbl_addr(self, value):
        self.write(reg("TBL_ADDR"), value)
        self.tbl_addr = value & 0x31FF

    def load_bank(self, chain):
        state = self.chains[chain]
        self.program.at(self.segment + state.pending_until + 1)
        gains, slopes = self.random_tables()
        self.set_tbl_addr(chain << H.SBD_TBL_ADDR_CHAIN_SHIFT)
        for table in range(TABLES):
            for entry in range(ENTRIES):
                self.table_entry(chain, gains[table, entry], slopes[table, entry])

    # Actions

    def act_table_load(self, chain):
        state = self.chains[chain]
        if state.pending(self.now) and state.pending_until - self.now > 4000:
            return
        self.load_bank(chain)
        self.read(chain_reg(chain, "ACT_STATUS"))

    def act_table_patch(self, chain):
        """A few entries anywhere, refused while a commit is pending."""
        self.set_tbl_addr(chain << 12 | int(self.rng.integers(0, 512)))
        for _ in range(int(self.rng.integers(1, 5))):
            gain = self.rng.integers(-2000, 2001, 2)
            if (self.tbl_addr >> 6) & 7 == 0:
                gain[0] += 16384
            self.table_entry(chain, gain, self.rng.integers(-300, 301, 2))
        self.read(reg("TBL_ADDR"))
        self.read(chain_reg(chain, "ACT_STATUS"))

    def act_commit(self, chain):
        kind = self.pick(("near", "near", "near", "late", "wrapped", "far", "lane3"))
        if kind == "far" and (chain == self.bounded or not self.resets or not self.chance(0.3)):
            kind = "near"
        self.act_commit_kind(chain, kind)

    def act_commit_kind(self, chain, kind, least=0, patch=True):
        state = self.chains[chain]
        now = self.now + 2
        if kind == "near":
            point = now + 1 + least + int(self.rng.integers(0, 400 - least))
            lane = int(self.rng.integers(0, 3))
        elif kind == "late":
            point, lane = now - int(self.rng.integers(0, 3000)), int(self.rng.integers(0, 3))
        elif kind == "wrapped":
            point, lane = now + 1 + (1 << 31) + int(self.rng.integers(0, 1 << 30)), 1
        elif kind == "far":
            point, lane = now + (1 << 24) + int(self.rng.integers(0, 1 << 28)), 2
        else:
            point, lane = now + 50, 3
        self.write(chain_reg(chain, "COMMIT_BEAT"), point & MAX32)
        cycle = self.now
        shadow_loaded = state.loaded[1 - state.bank(cycle)]
        other = lane == 3 or state.pending(cycle)
        unloaded = not (state.act & 1 or shadow_loaded)
        refused = other or unloaded
        self.write(chain_reg(chain, "COMMIT"), lane, refused=refused,
                   shadow="commit" if unloaded and not other else None)
        if not refused:
            state.bank(cycle)
            ahead = (point - (cycle + 1)) & MAX32
            name = cycle + 1 if ahead >= 1 << 31 else cycle + 1 + ahead
            state.flip_at = name + 1
            state.pending_until = name + 3
        self.read(chain_reg(chain, "ACT_STATUS"))
        if patch and self.chance(0.3):
            self.act_table_patch(chain)

    def act_bypass(self, chain):
        self.act_bypass_kind(chain, self.pick(("set", "clear", "clear", "shift", "taps")))

    def act_bypass_kind(self, chain, choice):
        state = self.chains[chain]
        shift = state.act & H.SBD_ACT_CTRL_SHIFT_MASK
        if choice == "clear" and chain != self.bounded and state.known.all():
            now = self.now
            bank = state.bank(now)
            accepted = not state.act & 1 or state.loaded[bank] and (
                state.loaded[1 - bank] or not state.pending(now))
            shadow = state.act & 1 and state.loaded[bank] and not accepted
            self.write(chain_reg(chain, "ACT_CTRL"), shift, refused=not accepted,
                       shadow="bypass_clear" if shadow else None)
            if accepted:
                state.act = shift
        elif choice == "shift":
            # Every shift change out of bypass is refused, whatever the new bypass bit
            new = (state.act + (int(self.rng.integers(1, 8)) << 4)) & 0x70
            if state.act & 1:
                self.write(chain_reg(chain, "ACT_CTRL"), new | 1)
                state.act = new | 1
                state.loaded = [False, False]
            else:
                self.write(chain_reg(chain, "ACT_CTRL"), new | int(self.rng.integers(0, 2)),
                           refused=True)
        elif choice == "taps":
            taps = int(self.rng.integers(0, 1 << 32))
            refused = not state.act & 1
            self.write(chain_reg(chain, "ACT_TAPS"), taps, refused=refused)
            if not refused:
                state.loaded = [False, False]
            self.read(chain_reg(chain, "ACT_TAPS"))
        else:
            self.write(chain_reg(chain, "ACT_CTRL"), shift | 1)
            state.act = shift | 1
        self.read(chain_reg(chain, "ACT_CTRL"))
        self.read(chain_reg(chain, "ACT_STATUS"))

    def act_shadow(self, chain):
        """Bypass cleared over a bank that is the only one loaded, then both new refusals.

        A taps write in bypass unloads both banks, and one bank is loaded and
        committed. With bypass clear a COMMIT is refused, and with bypass set
        again a COMMIT is taken, during which clearing bypass is refused.
        """
        state = self.chains[chain]
        if chain == self.bounded or not state.known.all():
            return
        # A far commit would hold the chain for the rest of the case
        if state.pending(self.now) and state.pending_until - self.now > 4000:
            return
        self.program.at(self.segment + state.pending_until + 1)
        shift = state.act & H.SBD_ACT_CTRL_SHIFT_MASK
        self.write(chain_reg(chain, "ACT_CTRL"), shift | 1)
        state.act = shift | 1
        self.write(chain_reg(chain, "ACT_TAPS"), int(self.rng.integers(0, 1 << 32)))
        state.loaded = [False, False]
        self.load_bank(chain)
        self.act_commit_now(chain)
        self.program.at(self.segment + state.pending_until + 1)
        self.write(chain_reg(chain, "ACT_CTRL"), shift)
        state.act = shift
        self.act_commit_kind(chain, "near", patch=False)
        self.write(chain_reg(chain, "ACT_CTRL"), shift | 1)
        state.act = shift | 1
        self.act_commit_kind(chain, "near", least=60, patch=False)
        self.act_bypass_kind(chain, "clear")

    def shadow_check(self, answer):
        """Model answers of the refusals above, and their count, or an AssertionError."""
        counts = {}
        for kind, commands in self.shadow_refused.items():
            answers = [answer(id(command)) for command in commands]
            # A reset of the closed-loop soak can drop commands placed after it
            answers = [a for a in answers if a is not None]
            taken = sum(1 for _, slverr in answers if not slverr)
            if taken:
                raise AssertionError(f"model takes {taken} of {len(answers)} {kind} writes "
                                     "that a shadow bank not loaded must refuse")
            if not answers:
                raise AssertionError(f"no {kind} refused for a shadow bank not loaded")
            counts[kind] = len(answers)
        return "refused for a shadow bank not loaded: " + ", ".join(
            f"{kind} {count}" for kind, count in counts.items())

    def act_cfr_enable(self, chain):
        state = self.chains[chain]
        enable = int(self.rng.integers(0, 4))
        if chain == self.bounded:
            enable |= 2
        now = self.now
        self.write(chain_reg(chain, "CFR_CTRL"), (state.ctrl & 0x30) | enable)
        for stage in range(2):
            if state.ctrl & (1 << stage) and not enable & (1 << stage):
                state.disabled[stage] = now
        state.ctrl = (state.ctrl & 0x30) | enable

    def act_cfr_window(self, chain):
        state = self.chains[chain]
        window = int(self.rng.integers(0, 4)) << 4
        if state.settled(0, self.now) and state.settled(1, self.now):
            self.write(chain_reg(chain, "CFR_CTRL"), window)
            state.ctrl = window
        elif state.ctrl & 3:
            # Any enable before the write refuses a window change
            new = (window ^ 0x10) if window == state.ctrl & 0x30 else window
            self.write(chain_reg(chain, "CFR_CTRL"), new | (state.ctrl & 3), refused=True)
        self.read(chain_reg(chain, "CFR_CTRL"))

    def act_cfr_settings(self, chain):
        state = self.chains[chain]
        stage = int(self.rng.integers(0, 2))
        names = (("CFR_THR1", "CFR_GAIN1"), ("CFR_THR2", "CFR_GAIN2"))[stage]
        rms = self.rms[chain] * 32768
        threshold = int(np.clip(rms * 10 ** (self.rng.uniform(2, 9) / 20), 300, 0x7FFF))
        if self.chance(0.1):
            threshold = int(self.rng.integers(0, 0x10000))
        gain = int(self.rng.integers(12000, 32000)) if self.chance(0.9) else \
            int(self.rng.integers(0, 0x10000))
        if state.ctrl & (1 << stage):
            self.write(chain_reg(chain, names[0]), threshold, refused=True)
            self.write(chain_reg(chain, names[1]), gain, refused=True)
        elif state.settled(stage, self.now) and not (chain == self.bounded and stage == 1):
            self.write(chain_reg(chain, names[0]), threshold)
            self.write(chain_reg(chain, names[1]), gain)
        else:
            return
        self.read(chain_reg(chain, names[0]))
        self.read(chain_reg(chain, names[1]))

    def act_pulse(self, chain):
        state = self.chains[chain]
        tap = int(self.rng.integers(0, 128))
        self.write(reg("PULSE_ADDR"), chain << 12 | tap)
        if self.chance(0.3):
            for _ in range(int(self.rng.integers(1, 4))):
                self.read(reg("PULSE_DATA"))
        else:
            for _ in range(int(self.rng.integers(1, 6))):
                value = self.pulse[chain][tap] + self.rng.integers(-40, 41, 2)
                if self.chance(0.1):
                    strb = int(self.rng.integers(0, 15))
                    self.write(reg("PULSE_DATA"), wf.pack_iq(*value), strb, refused=True)
                    continue
                # A busy generator refuses it too, which only the model knows
                self.write(reg("PULSE_DATA"), wf.pack_iq(*value), refused=bool(state.ctrl & 3))
                tap = (tap + 1) & 127
        self.read(reg("PULSE_ADDR"))

    def act_counters(self, chain):
        names = ("CFR_DROP1", "CFR_DROP2", "CFR_RESID")
        for name in names:
            self.read(chain_reg(chain, name))
        if self.chance(0.4):
            name = self.pick(names)
            if chain == self.bounded and name != "CFR_DROP1":
                return
            self.write(chain_reg(chain, name), int(self.rng.integers(0, 1 << 32)))
            self.read(chain_reg(chain, name))

    def act_irq(self, chain):
        if self.chance(0.5):
            self.write(reg("IRQ_ENABLE"), int(self.rng.integers(0, 1 << 32)))
            self.read(reg("IRQ_ENABLE"))
        self.read(reg("IRQ_STATUS"))
        if self.chance(0.7):
            self.write(reg("IRQ_STATUS"), int(self.rng.integers(0, 1 << 32)) & self.irq_clear)
            self.read(reg("IRQ_STATUS"))

    def act_registers(self, chain):
        """Legal and refused accesses to registers that do not touch the datapath."""
        kinds = ("readonly", "unmapped", "strobe", "gain_limit", "misc_read", "unaligned")
        kind = self.pick(kinds + ("engine", "engine_bad") if self.engine else kinds)
        if kind == "engine":
            name = self.pick(ENGINE_RW + DISCARDS + ("SEQ_CTRL",))
            value = int(self.rng.integers(0, 1 << 32))
            if name == "SEQ_CTRL" and value & 3 == 3:
                value &= ~1
            if name == "REFINE":
                value = (value & ~0x1F) | int(self.rng.integers(0, 21))
            if name == "COMMIT_LEAD":
                value = (value & ~0x1FF) | int(self.rng.integers(0, 257))
            self.write(reg(name), value)
            self.read(reg(name))
        elif kind == "engine_bad":
            name, value = self.pick((("REFINE", 21 + int(self.rng.integers(0, 11))),
                                     ("COMMIT_LEAD", 257 + int(self.rng.integers(0, 255))),
                                     ("SEQ_CTRL", 3 | int(self.rng.integers(0, 1 << 16)) << 2)))
            self.write(reg(name), value, refused=True)
            self.read(reg(name))
        elif kind == "readonly":
            if self.chance(0.5):
                name = self.pick(("ID", "BEAT_COUNT") + (ENGINE_RO if self.engine else ()))
                self.write(reg(name), int(self.rng.integers(0, 1 << 32)), refused=True)
                self.read(reg(name))
            else:
                self.write(chain_reg(chain, "ACT_STATUS"), MAX32, refused=True)
                self.read(chain_reg(chain, "ACT_STATUS"))
        elif kind == "unmapped":
            if self.chance(0.5):
                addr = self.pick(UNMAPPED)
            else:
                addr = H.SBD_CHAIN_BASE + H.SBD_CHAIN_STRIDE * chain + self.pick(UNMAPPED_CHAIN)
            self.write(addr, int(self.rng.integers(0, 1 << 32)), refused=True)
            self.read(addr)
        elif kind == "strobe":
            strb = int(self.rng.integers(0, 15))
            if self.chance(0.5):
                addr = chain_reg(chain, self.pick(CHAIN_ALL))
            else:
                addr = reg(self.pick(("IRQ_STATUS", "IRQ_ENABLE", "TBL_ADDR", "TBL_GAIN",
                                      "TBL_SLOPE", "PULSE_ADDR")
                                     + (ENGINE_RW if self.engine else ())))
            self.write(addr, int(self.rng.integers(0, 1 << 32)), strb, refused=True)
            if addr & 0xFF != reg("COMMIT"):
                self.read(addr)
            self.read(reg("TBL_ADDR"))
        elif kind == "gain_limit":
            if self.chance(0.5):
                self.write(chain_reg(chain, "GAIN_LIMIT"), 0x8000 + int(self.rng.integers(0, 0x8000)),
                           refused=True)
            else:
                self.write(chain_reg(chain, "GAIN_LIMIT"),
                           int(self.rng.integers(0, 0x8000)) | int(self.rng.integers(0, 1 << 16)) << 16)
            self.read(chain_reg(chain, "GAIN_LIMIT"))
        elif kind == "misc_read":
            for name in self.rng.choice(CHAIN_ALL, 3):
                self.read(chain_reg(chain, str(name)))
            self.read(reg("BEAT_COUNT"))
            self.read(reg(self.pick(("ID", "TBL_GAIN", "TBL_SLOPE")
                                    + (("SEQ_STATUS", "MEM_ADDR") if self.engine else ()))))
        else:
            # Bits [1:0] of the address are ignored
            addr = chain_reg(chain, self.pick(CHAIN_RW)) | int(self.rng.integers(1, 4))
            self.read(addr)
            self.read(reg("BEAT_COUNT") | 2)

    def act_reset(self, chain):
        if not self.resets:
            return
        start = self.program.cycle
        length = int(self.rng.integers(1, 9))
        self.program.cmds.append(("RST", start, length))
        self.reset_at(start, length)
        self.read(reg("IRQ_STATUS"))
        self.read(reg("BEAT_COUNT"))
        if self.bounded is not None:
            self.bound_off.append((start, self.program.cycle))
            self.bounded_on()

    def reset_at(self, start, length):
        """Generator state after a reset of length cycles from start, which the caller placed."""
        self.segment = start + length
        self.program.cycle = self.segment + (1 if self.chance(0.5) else
                                             int(self.rng.integers(2, 200)))
        for state in self.chains:
            state.clear()
        self.tbl_addr = 0
        self.tbl_gain = 0
        self.program.tbl_gain = 0

    def bounded_on(self):
        chain = self.bounded
        self.write(chain_reg(chain, "CFR_THR2"), self.bound_thr)
        self.write(chain_reg(chain, "CFR_CTRL"), 0x10)
        self.write(chain_reg(chain, "CFR_CTRL"), 0x10 | 2)
        self.chains[chain].ctrl = 0x12
        self.bound_off[-1] = (self.bound_off[-1][0], self.program.cycle)

    # Case

    def start(self):
        self.read(reg("ID"))
        for chain in self.software:
            self.load_pulse(chain)
        if self.bounded is not None:
            self.bound_thr = int(self.rms[self.bounded] * 32768 * 10 ** (6 / 20))
            self.bound_off.append((0, self.program.cycle))
            self.bounded_on()
        # Both banks of every chain but the bounded one, so bypass can be cleared later
        for chain in self.software:
            if chain == self.bounded:
                continue
            for _ in range(2):
                self.load_bank(chain)
                self.act_commit_now(chain)
        # Each seed meets both refusals of a shadow bank that is not loaded at least once
        chain = next(k for k in self.software if k != self.bounded)
        self.act_shadow(chain)

    def act_commit_now(self, chain):
        state = self.chains[chain]
        self.write(chain_reg(chain, "COMMIT_BEAT"), 0)
        cycle = self.now
        self.write(chain_reg(chain, "COMMIT"), 0)
        state.bank(cycle)
        state.flip_at = cycle + 2
        state.pending_until = cycle + 4

    def fill(self, until):
        """Random actions on the software chains until the cursor passes until."""
        actions = [getattr(self, "act_" + name) for name in self.weights]
        weights = np.array(list(self.weights.values()), float)
        weights /= weights.sum()
        while self.program.cycle < until:
            action = actions[int(self.rng.choice(len(actions), p=weights))]
            action(self.pick(self.software))
            if self.chance(0.3):
                self.program.at(self.program.cycle + int(self.rng.integers(1, 400)))

    def run(self):
        self.start()
        self.fill(self.length)
        return self.finish()

    def closing(self):
        self.program.at(self.program.cycle + DRAIN)
        for chain in self.software:
            for name in CHAIN_RW + ("ACT_STATUS", "CFR_DROP1", "CFR_DROP2", "CFR_RESID"):
                self.read(chain_reg(chain, name))
        for name in ("IRQ_STATUS", "IRQ_ENABLE", "TBL_ADDR", "PULSE_ADDR", "BEAT_COUNT"):
            self.read(reg(name))

    # Stimulus

    def traffic(self, cycles):
        rng = self.rng
        valid = np.zeros((cycles, CHAINS), bool)
        data = np.zeros((cycles, CHAINS, LANES, 2), np.int64)
        for chain in range(CHAINS):
            ofdm = wf.to_beats(wf.ofdm_2x100(3 * cycles, rms=self.rms[chain],
                                             seed=int(rng.integers(1, 1 << 30))))
            position = 0
            while position < cycles:
                span = int(rng.integers(100, 3000))
                stop = min(cycles, position + span)
                n = stop - position
                kind = self.pick(("ofdm", "ofdm", "ofdm", "loud", "noise", "peaks", "full", "zero"))
                if kind == "ofdm":
                    block = ofdm[position:stop]
                elif kind == "loud":
                    block = ofdm[position:stop] * rng.uniform(1.5, 3.0)
                elif kind == "noise":
                    block = rng.normal(0, rng.choice([1500, 5000, 11000]), (n, LANES, 2))
                elif kind == "peaks":
                    block = rng.normal(0, 800, (n, LANES, 2))
                    spots = rng.random((n, LANES)) < 0.02
                    block[spots] = wf.random_iq(rng, (int(spots.sum()),), 30000)
                elif kind == "full":
                    block = wf.random_iq(rng, (n, LANES))
                else:
                    block = np.zeros((n, LANES, 2))
                data[position:stop, chain] = np.clip(np.round(block), -32768, 32767)
                on = wf.random_valid(rng, n, 1, mean_on=int(rng.integers(50, 3000)),
                                     mean_off=int(rng.integers(1, 400)))[:, 0]
                holes = rng.random(n) < self.pick((0.0, 0.01, 0.1, 0.5))
                valid[position:stop, chain] = on & ~holes
                position = stop
        if self.bounded is not None:
            for begin, end in self.bound_off:
                valid[begin:end + 2, self.bounded] = False
        return valid, data

    def finish(self):
        last = self.program.cycle
        self.closing()
        cycles = self.program.cycle + 2
        valid, data = self.traffic(cycles)
        valid[last:] = False
        bounds = [(self.bounded, self.bound_thr)] if self.bounded is not None else []
        return valid, data, self.program.cmds, bounds, self.shadow_check


# The two mixes, each run at two seeds: one that stays on the register rules,
# tables and commits with frequent resets, and one that stays in traffic with
# the CFR searching and a chain under the bound check

REGISTER_MIX = dict(table_load=2, table_patch=4, commit=6, bypass=6, cfr_enable=5, cfr_window=2,
                    cfr_settings=5, pulse=4, counters=3, irq=4, registers=10, reset=1, shadow=1)
TRAFFIC_MIX = dict(table_load=1, table_patch=2, commit=4, bypass=4, cfr_enable=8, cfr_window=2,
                   cfr_settings=8, pulse=3, counters=2, irq=3, registers=3, shadow=1)


def soak_registers_1201():
    """Register mix, seed 1201, 120,000 cycles."""
    return Soak(1201, 120_000, REGISTER_MIX).run()


def soak_registers_5813():
    """Register mix, seed 5813, 120,000 cycles."""
    return Soak(5813, 120_000, REGISTER_MIX).run()


def soak_traffic_2719():
    """Traffic mix, seed 2719, 150,000 cycles, chain 3 under the bound check, no reset."""
    return Soak(2719, 150_000, TRAFFIC_MIX, bounded=3, resets=False).run()


def soak_traffic_7741():
    """Traffic mix with resets, seed 7741, 150,000 cycles, chain 1 under the bound check."""
    return Soak(7741, 150_000, dict(TRAFFIC_MIX, reset=1), bounded=1).run()


CASES = [
    ("soak_registers_1201", soak_registers_1201),
    ("soak_registers_5813", soak_registers_5813),
    ("soak_traffic_2719", soak_traffic_2719),
    ("soak_traffic_7741", soak_traffic_7741),
]
