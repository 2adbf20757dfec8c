"""Register walk and APB writes in reset, with values from the register tables of the spec."""
import zlib

from cases_directed import Case, MAX32
from cases_header import CHAIN_NAMES, header_offsets, load_header

CHAINS = 4

# Register tables of the interface specification: access, reset value, field bits
# and the largest accepted field value. None marks a register without a reset value.
SPEC = {
    "ID": ("RO", 0x5BD00001, 0, None),
    "BEAT_COUNT": ("RO", 0, 0, None),
    "IRQ_STATUS": ("W1C", 0, 0x001FFFFF, None),
    "IRQ_ENABLE": ("RW", 0, 0x001FFFFF, None),
    "TBL_ADDR": ("RW", 0, 0x000031FF, None),
    "TBL_GAIN": ("RW", 0, MAX32, None),
    "TBL_SLOPE": ("RW", 0, MAX32, None),
    "PULSE_ADDR": ("RW", 0, 0x0000307F, None),
    "PULSE_DATA": ("RW", None, MAX32, None),
    "CFR_CTRL": ("RW", 0, 0x00000033, None),
    "CFR_THR1": ("RW", 0x7FFF, 0xFFFF, None),
    "CFR_THR2": ("RW", 0x7FFF, 0xFFFF, None),
    "CFR_GAIN1": ("RW", 24167, 0xFFFF, None),
    "CFR_GAIN2": ("RW", 24167, 0xFFFF, None),
    "CFR_DROP1": ("RC", 0, 0, None),
    "CFR_DROP2": ("RC", 0, 0, None),
    "CFR_RESID": ("RC", 0, 0, None),
    "ACT_CTRL": ("RW", 0x1, 0x71, None),
    "ACT_TAPS": ("RW", 0x76543210, MAX32, None),
    "ACT_STATUS": ("RO", 0, 0, None),
    "COMMIT_BEAT": ("RW", 0, MAX32, None),
    "COMMIT": ("WO", None, 0x3, None),
    "GAIN_LIMIT": ("RW", 24576, 0xFFFF, 32767),
    "SEQ_CTRL": ("RW", 0, 0xFF33, None),
    "SEQ_CMD": ("WO", None, 0x7, None),
    "SEQ_STATUS": ("RO", 0, 0, None),
    "SETTLE": ("RW", 512, 0xFFFF, None),
    "RETRY": ("RW", 0x04000003, 0xFFFF000F, None),
    "CLIP_MAX": ("RW", 16, 0xFFFF, None),
    "LOW_POWER": ("RW", 0x00100000, MAX32, None),
    "ALIGN_RATIO": ("RW", 20, 0xFF, None),
    "LOADING": ("RW", 8, 0xFF, None),
    "REFINED_LOADING": ("RW", 8, 0xFF, None),
    "MU": ("RW", 0x8000, 0xFFFF, None),
    "REFINE": ("RW", 12, 0x1F, 20),
    "REFINE_THRESHOLD": ("RW", 0x100, MAX32, None),
    "VERIFY_MARGIN": ("RW", 37888, 0xFFFF, None),
    "COMMIT_LEAD": ("RW", 64, 0x1FF, 256),
    "STEADY_RHO": ("RW", 3264, 0xFFFF, None),
    "DISCARD_TDD": ("RC", 0, 0, None),
    "DISCARD_OBS": ("RC", 0, 0, None),
    "DISCARD_CLIP": ("RC", 0, 0, None),
    "DISCARD_LOWPWR": ("RC", 0, 0, None),
    "DISCARD_UNSTEADY": ("RC", 0, 0, None),
    "MEM_ADDR": ("RW", 0, 0x003FFFFF, None),
    "MEM_DATA": ("RW", None, MAX32, None),
}
for _name in ("ALIGN_DELAY", "GAIN_I", "GAIN_Q", "DC_I", "DC_Q", "RECIP_I", "RECIP_Q",
              "RECIP_SHIFT", "FARROW0", "FARROW1", "FARROW2", "FARROW3", "ITER_CYCLES",
              "UNREFINED_ERR"):
    SPEC[_name] = ("RO", 0, 0, None)

# Words of each engine memory behind MEM_DATA, current coefficients writable
MEM_WORDS = (8193, 8193, 1956, 48, 48, 48, 96)
MEM_COEF = 3
# Memories read only with the engine idle, and refused around a reset
MEM_IDLE_READ = (0, 1, 2, 5, 6)
LATE_COMMIT_SHIFT = 12
LATE_VISIBLE = 3
# Gap between TBL_SLOPE and PULSE_ADDR
UNMAPPED = 0x01C


def patterns():
    """All ones, all zeros, alternating, then a walking one and a walking zero."""
    values = [MAX32, 0, 0x55555555, 0xAAAAAAAA]
    values += [1 << bit for bit in range(32)]
    values += [MAX32 ^ (1 << bit) for bit in range(32)]
    return values


def sext18(value):
    value &= 0x3FFFF
    return (value - 0x40000 if value & 0x20000 else value) & MAX32


def check_header(h):
    """The header's field masks and reset values against the register tables."""
    pairs = [
        (h.SBD_IRQ_MASK, SPEC["IRQ_STATUS"][2]),
        (h.SBD_TBL_ADDR_ENTRY_MASK | h.SBD_TBL_ADDR_TABLE_MASK | h.SBD_TBL_ADDR_CHAIN_MASK,
         SPEC["TBL_ADDR"][2]),
        (h.SBD_PULSE_ADDR_TAP_MASK | h.SBD_PULSE_ADDR_CHAIN_MASK, SPEC["PULSE_ADDR"][2]),
        (h.SBD_CFR_CTRL_EN1 | h.SBD_CFR_CTRL_EN2 | h.SBD_CFR_CTRL_WIN_MASK, SPEC["CFR_CTRL"][2]),
        (h.SBD_CFR_VALUE_MASK, SPEC["CFR_THR1"][2]),
        (h.SBD_ACT_CTRL_BYPASS | h.SBD_ACT_CTRL_SHIFT_MASK, SPEC["ACT_CTRL"][2]),
        (h.SBD_COMMIT_LANE_MASK, SPEC["COMMIT"][2]),
        (h.SBD_GAIN_LIMIT_MAX, SPEC["GAIN_LIMIT"][3]),
        (h.SBD_SEQ_CTRL_MODE_MASK | h.SBD_SEQ_CTRL_CHAIN_MASK | h.SBD_SEQ_CTRL_MASK_MASK
         | h.SBD_SEQ_CTRL_ROT_MASK, SPEC["SEQ_CTRL"][2]),
        (h.SBD_SEQ_CMD_START | h.SBD_SEQ_CMD_STOP | h.SBD_SEQ_CMD_INIT, SPEC["SEQ_CMD"][2]),
        (h.SBD_RETRY_TRIES_MASK | h.SBD_RETRY_HOLDOFF_MASK, SPEC["RETRY"][2]),
        (h.SBD_REFINE_MAX, SPEC["REFINE"][3]),
        (h.SBD_COMMIT_LEAD_MAX, SPEC["COMMIT_LEAD"][3]),
        (h.SBD_MEM_ADDR_WORD_MASK | h.SBD_MEM_ADDR_MEM_MASK | h.SBD_MEM_ADDR_CHAIN_MASK,
         SPEC["MEM_ADDR"][2]),
        (h.SBD_BLOCK_ID, SPEC["ID"][1]),
        (h.SBD_MEM_COEF_WORDS, MEM_WORDS[MEM_COEF]),
        (h.SBD_MEM_SOLUTION_WORDS, MEM_WORDS[6]),
        (h.SBD_MEM_ACC_WORDS, MEM_WORDS[2]),
        (h.SBD_MEM_CAPTURE_WORDS, MEM_WORDS[0]),
    ]
    for name in SPEC:
        reset = getattr(h, "SBD_RST_" + name, None)
        if reset is None and name.startswith("CFR_"):
            reset = getattr(h, "SBD_RST_" + name[:-1], None)
        if reset is not None:
            pairs.append((reset, SPEC[name][1]))
    bad = [index for index, (header, spec) in enumerate(pairs) if header != spec]
    if bad:
        raise AssertionError(f"header disagrees with the register tables: {bad}")


class Registers:
    """Every register as the spec says it must read, driven through one Case.

    Writes are judged by the access rules of the spec, and reads expect the
    value those rules leave. Commits are always late, so that a swap and its
    status bit follow from the write cycle alone.
    """

    def __init__(self, case):
        self.case = case
        self.h = load_header()
        check_header(self.h)
        offsets, base, stride = header_offsets()
        missing = sorted(set(SPEC) - set(offsets))
        if missing:
            raise AssertionError(f"header lacks {missing}")
        self.map = {}
        for name, offset in offsets.items():
            if name in CHAIN_NAMES:
                for chain in range(CHAINS):
                    self.map[base + chain * stride + offset] = (name, chain)
            else:
                self.map[offset] = (name, None)
        if len(self.map) != len(SPEC) - len(CHAIN_NAMES) + CHAINS * len(CHAIN_NAMES):
            raise AssertionError("header and register tables list different registers")
        self.pulse = {}
        self.clear_state()

    def clear_state(self):
        self.value = {addr: SPEC[name][1] for addr, (name, _) in self.map.items()}
        self.loaded = [[False, False] for _ in range(CHAINS)]
        self.commits = [[] for _ in range(CHAINS)]
        self.status_sets = []
        self.status_clears = []
        self.coef = {}

    def addr(self, name, chain=None):
        for addr, key in self.map.items():
            if key == (name, chain):
                return addr
        raise KeyError(name)

    def registers(self):
        return sorted(self.map)

    # State that depends on time

    def bank(self, chain, cycle):
        return sum(1 for _, swap in self.commits[chain] if swap + 1 <= cycle) & 1

    def pending(self, chain, cycle):
        return any(written + 1 <= cycle <= swap + 3 for written, swap in self.commits[chain])

    def status(self, cycle):
        bits = 0
        for bit in range(21):
            sets = [t for t, b in self.status_sets if b >> bit & 1 and t <= cycle]
            if not sets:
                continue
            last = max(sets)
            if not any(last < t <= cycle and b >> bit & 1 for t, b in self.status_clears):
                bits |= 1 << bit
        return bits

    # Expected reads

    def expect(self, addr, cycle):
        """Value and pslverr of a read with its access phase in cycle."""
        setup = cycle - 1
        key = self.map.get(addr & 0xFFFC)
        if key is None:
            return 0, True
        name, chain = key
        access = SPEC[name][0]
        if name == "BEAT_COUNT":
            return max(setup - self.case.epoch, 0) & MAX32, False
        if name == "IRQ_STATUS":
            return self.status(setup), False
        if name == "ACT_STATUS":
            loaded = self.loaded[chain]
            return (self.bank(chain, setup) | self.pending(chain, setup) << 1
                    | loaded[0] << 2 | loaded[1] << 3), False
        if name == "PULSE_DATA":
            address = self.value[self.addr("PULSE_ADDR")]
            return self.pulse.get((address >> 12 & 3, address & 0x7F)), False
        if name == "MEM_DATA":
            address = self.value[self.addr("MEM_ADDR")]
            memory, word = address >> 16 & 0xF, address & 0xFFFF
            if memory >= len(MEM_WORDS) or word >= MEM_WORDS[memory]:
                return 0, True
            # Setup phase in reset or in the first cycle after it, or held through it
            if memory in MEM_IDLE_READ and setup <= self.case.epoch:
                return 0, True
            if memory != MEM_COEF:
                return None, False
            return self.coef.get((address >> 20 & 3, word)), False
        if access in ("WO", "RC") or (access == "RO" and name != "ID"):
            return 0, False
        return self.value[addr & 0xFFFC], False

    def read(self, addr, mask=MAX32, setup=None):
        cycle = self.case.now
        value, err = self.expect(addr, cycle)
        self.case.read(addr, value, err=err, mask=mask if value is not None else 0, setup=setup)
        name = self.map.get(addr & 0xFFFC, (None,))[0]
        if name == "PULSE_DATA":
            self.step("PULSE_ADDR", 0x7F)
        elif name == "MEM_DATA" and not err:
            self.step("MEM_ADDR", 0xFFFF)
        return value

    def step(self, name, field):
        addr = self.addr(name)
        value = self.value[addr]
        self.value[addr] = (value & ~field) | ((value + 1) & field)

    # Writes, judged by the access rules

    def write(self, addr, data, strb=0xF, setup=None):
        cycle = self.case.now
        data &= MAX32
        ok = self.accept(addr & 0xFFFC, data, strb, cycle)
        self.case.write(addr, data, strb=strb, err=not ok, setup=setup)
        return ok

    def accept(self, addr, data, strb, cycle):
        key = self.map.get(addr)
        if key is None:
            return False
        name, chain = key
        access, _, mask, limit = SPEC[name]
        # A partial write changes nothing, not even an address that steps
        if strb != 0xF or access == "RO":
            return False
        field = data & mask

        if access == "RC":
            return True
        if name == "IRQ_STATUS":
            self.status_clears.append((cycle + 1, field))
            return True
        if name == "SEQ_CMD":
            start, init = self.h.SBD_SEQ_CMD_START, self.h.SBD_SEQ_CMD_INIT
            if bin(field & (start | self.h.SBD_SEQ_CMD_STOP | init)).count("1") > 1:
                return False
            if field & (start | init):
                raise ValueError("the walk never starts the engine")
            return True
        if name == "COMMIT":
            return self.commit(chain, field, cycle)
        if name == "TBL_SLOPE":
            table_addr = self.addr("TBL_ADDR")
            address = self.value[table_addr]
            target = address >> 12 & 3
            if self.pending(target, cycle):
                return False
            self.loaded[target][1 - self.bank(target, cycle)] = True
            self.step("TBL_ADDR", 0x1FF)
        elif name == "PULSE_DATA":
            address = self.value[self.addr("PULSE_ADDR")]
            target = address >> 12 & 3
            self.step("PULSE_ADDR", 0x7F)
            if self.value[self.addr("CFR_CTRL", target)] & 3:
                return False
            self.pulse[target, address & 0x7F] = data
            return True
        elif name == "MEM_DATA":
            address = self.value[self.addr("MEM_ADDR")]
            memory, word = address >> 16 & 0xF, address & 0xFFFF
            if memory != MEM_COEF or word >= MEM_WORDS[MEM_COEF]:
                return False
            self.coef[address >> 20 & 3, word] = sext18(data)
            self.step("MEM_ADDR", 0xFFFF)
            return True
        elif name == "CFR_CTRL":
            old = self.value[addr]
            if (field ^ old) & 0x30 and (field | old) & 0x3:
                return False
        elif name in ("CFR_THR1", "CFR_GAIN1", "CFR_THR2", "CFR_GAIN2"):
            stage = 1 if name.endswith("1") else 2
            if self.value[self.addr("CFR_CTRL", chain)] & stage:
                return False
        elif name == "ACT_CTRL":
            old = self.value[addr]
            shift_change = (field ^ old) & 0x70
            if shift_change and not old & field & 1:
                return False
            if old & 1 and not field & 1 and not self.loaded[chain][self.bank(chain, cycle)]:
                return False
            if shift_change:
                self.loaded[chain] = [False, False]
        elif name == "ACT_TAPS":
            if not self.value[self.addr("ACT_CTRL", chain)] & 1:
                return False
            self.loaded[chain] = [False, False]
        elif name == "SEQ_CTRL":
            if field & 3 == 3:
                return False
        elif limit is not None and field > limit:
            return False
        self.value[addr] = field
        return True

    def commit(self, chain, lane, cycle):
        if lane == 3 or self.pending(chain, cycle):
            return False
        beat = self.value[self.addr("COMMIT_BEAT", chain)]
        ahead = (beat - (cycle + 1 - self.case.epoch)) & MAX32
        if ahead < 1 << 31:
            raise ValueError("the walk commits only at points already passed")
        self.commits[chain].append((cycle, cycle + 1))
        self.status_sets.append((cycle + LATE_VISIBLE, 1 << (LATE_COMMIT_SHIFT + chain)))
        return True

    # Sequences

    def sweep(self):
        """Read every register, address steps of the data windows included."""
        self.case.read_beat_count()
        for addr in self.registers():
            self.read(addr)

    def walk(self, addr, keep=0, drop=0, strobe=0):
        """Every pattern written and read back, then a partial write that must change nothing."""
        for index, pattern in enumerate(patterns()):
            self.write(addr | index & 3, (pattern | keep) & ~drop)
            self.read(addr | index >> 2 & 3)
        before, _ = self.expect(addr, self.case.now)
        self.write(addr, ~(before or 0), strb=strobe % 15)
        self.read(addr)

    def signature(self, addr):
        """A value of its own for every register, left there to show up any alias."""
        name, chain = self.map[addr]
        _, _, mask, limit = SPEC[name]
        value = zlib.crc32(f"{name} {chain}".encode()) & mask
        if limit is not None:
            value %= limit + 1
        if name == "SEQ_CTRL":
            value &= ~3
        if name == "CFR_CTRL":
            value &= 0x30
        if name == "ACT_CTRL":
            value |= 1
        return value

    def write_signature(self, addr):
        self.write(addr, self.signature(addr))

    def reset(self, cycle, length):
        self.case.reset(cycle, length)
        self.clear_state()


def finish_trimmed(case):
    """Finish the case eight cycles after its last command."""
    case.cycles = case.now + 8
    if case.cycles > len(case.tvalid):
        raise AssertionError(f"case needs {case.cycles} cycles")
    case.tvalid = case.tvalid[:case.cycles]
    case.tdata = case.tdata[:case.cycles]
    return case.finish()


def register_walk():
    """Every register of the map: reset value, then every field walked and read back."""
    case = Case(40000, 31)
    regs = Registers(case)
    h = regs.h
    a = regs.addr
    regs.sweep()

    # Plain read-write registers, each left at its own value
    plain = ["IRQ_ENABLE", "TBL_ADDR", "TBL_GAIN", "PULSE_ADDR", "MEM_ADDR", "SETTLE", "RETRY",
             "CLIP_MAX", "LOW_POWER", "ALIGN_RATIO", "LOADING", "MU", "REFINE",
             "REFINE_THRESHOLD", "VERIFY_MARGIN", "COMMIT_LEAD", "STEADY_RHO"]
    per_chain = ["CFR_THR1", "CFR_THR2", "CFR_GAIN1", "CFR_GAIN2", "ACT_TAPS", "COMMIT_BEAT",
                 "GAIN_LIMIT"]
    targets = [a(name) for name in plain]
    targets += [a(name, chain) for chain in range(CHAINS) for name in per_chain]
    targets.append(a("REFINED_LOADING"))
    for index, addr in enumerate(targets):
        regs.walk(addr, strobe=index)
        regs.write_signature(addr)

    # Registers with write rules, walked as they are and with the rule bits held
    sequencer = a("SEQ_CTRL")
    regs.walk(sequencer)
    regs.walk(sequencer, drop=h.SBD_SEQ_CTRL_MODE_MASK, strobe=3)
    regs.write_signature(sequencer)
    for chain in range(CHAINS):
        limit = a("GAIN_LIMIT", chain)
        regs.walk(limit, drop=0xFFFF8000, strobe=chain)
        regs.write_signature(limit)
        ctrl = a("CFR_CTRL", chain)
        regs.walk(ctrl, strobe=chain + 4)
        regs.walk(ctrl, drop=h.SBD_CFR_CTRL_EN1 | h.SBD_CFR_CTRL_EN2, strobe=chain + 8)
        regs.write_signature(ctrl)
        act = a("ACT_CTRL", chain)
        regs.walk(act, strobe=chain + 1)
        regs.walk(act, keep=h.SBD_ACT_CTRL_BYPASS, strobe=chain + 5)
        regs.write_signature(act)

    # Counters clear on any write, read-only registers ignore every write
    for index, addr in enumerate(regs.registers()):
        name, _ = regs.map[addr]
        if SPEC[name][0] in ("RC", "RO"):
            for pattern in patterns()[:4]:
                regs.write(addr, pattern)
                regs.read(addr)
            regs.write(addr, MAX32, strb=index % 15)
            regs.read(addr)

    # Commands: a stop alone is accepted with the engine idle, two or more bits refused
    command = a("SEQ_CMD")
    start_or_init = h.SBD_SEQ_CMD_START | h.SBD_SEQ_CMD_INIT
    for index, pattern in enumerate(patterns()):
        if pattern & start_or_init and pattern & start_or_init != start_or_init:
            continue
        regs.write(command | index & 3, pattern)
        regs.read(command)
        regs.read(a("SEQ_STATUS"))
    regs.write(command, h.SBD_SEQ_CMD_STOP, strb=0x7)

    # Table entries: every pattern stored, each write steps TBL_ADDR and loads the shadow bank
    regs.write(a("TBL_ADDR"), 2 << h.SBD_TBL_ADDR_CHAIN_SHIFT)
    for pattern in patterns():
        regs.write(a("TBL_SLOPE"), pattern)
        regs.read(a("TBL_SLOPE"))
        regs.read(a("TBL_ADDR"))
    regs.write(a("TBL_SLOPE"), 0x12345678, strb=0xC)
    regs.read(a("TBL_ADDR"))
    regs.read(a("ACT_STATUS", 2))

    # Pulse taps: written in turn, refused with partial strobes or with a stage on, read back
    chain = 1
    pulse_addr = a("PULSE_ADDR")
    regs.write(pulse_addr, chain << h.SBD_PULSE_ADDR_CHAIN_SHIFT)
    for pattern in patterns():
        regs.write(a("PULSE_DATA"), pattern)
    regs.read(pulse_addr)
    regs.write(pulse_addr, chain << h.SBD_PULSE_ADDR_CHAIN_SHIFT | 5)
    regs.write(a("PULSE_DATA"), 0x0BAD0BAD, strb=0x3)
    regs.read(pulse_addr)
    regs.write(a("CFR_CTRL", chain), h.SBD_CFR_CTRL_EN2 | regs.signature(a("CFR_CTRL", chain)))
    regs.write(a("PULSE_DATA"), 0x0BAD0BAD)
    regs.read(pulse_addr)
    regs.write(a("CFR_CTRL", chain), regs.signature(a("CFR_CTRL", chain)))
    regs.write(pulse_addr, chain << h.SBD_PULSE_ADDR_CHAIN_SHIFT)
    for _ in patterns():
        regs.read(a("PULSE_DATA"))
    regs.read(pulse_addr)

    # Current coefficients: every pattern through the 18-bit parts, reads of the other memories
    chain = 3
    mem_addr = a("MEM_ADDR")
    coef = chain << h.SBD_MEM_ADDR_CHAIN_SHIFT | MEM_COEF << h.SBD_MEM_ADDR_MEM_SHIFT
    words = MEM_WORDS[MEM_COEF]
    values = patterns()
    for first in range(0, len(values), words):
        batch = values[first:first + words]
        regs.write(mem_addr, coef)
        for pattern in batch:
            regs.write(a("MEM_DATA"), pattern)
        regs.read(mem_addr)
        regs.write(mem_addr, coef)
        for _ in batch:
            regs.read(a("MEM_DATA"))
        regs.read(mem_addr)
    regs.write(mem_addr, coef | 7)
    regs.write(a("MEM_DATA"), MAX32, strb=0xE)
    regs.read(mem_addr)
    regs.read(a("MEM_DATA"))
    for memory in range(len(MEM_WORDS) + 1):
        regs.write(mem_addr, chain << h.SBD_MEM_ADDR_CHAIN_SHIFT
                   | memory << h.SBD_MEM_ADDR_MEM_SHIFT | 1)
        regs.read(a("MEM_DATA"))
        regs.write(a("MEM_DATA"), 0x00015555)
        regs.read(mem_addr)

    # Late commits on every chain: the lane field, a commit or an entry refused while one is
    # pending, and the bank in ACT_STATUS
    regs.write(a("TBL_ADDR"), 0)
    for chain in range(CHAINS):
        regs.write(a("COMMIT_BEAT", chain), 0)
    commit = a("COMMIT", 0)
    for index, pattern in enumerate(patterns()):
        cycle = case.now
        if regs.write(commit | index & 3, pattern):
            if index % 8 == 0:
                regs.write(commit, 0)
                regs.write(a("TBL_SLOPE"), 0)
            regs.read(commit)
            case.skip_to(cycle + 4)
            regs.read(a("ACT_STATUS", 0))
            case.skip_to(cycle + 6)
        else:
            regs.read(commit)
    regs.read(a("TBL_ADDR"))

    # W1C on the late commit bits, raised again whenever the walk has cleared them all
    status = a("IRQ_STATUS")
    late = 0xF << LATE_COMMIT_SHIFT
    for index, pattern in enumerate(patterns()):
        if regs.status(case.now - 1) & late == 0:
            for chain in range(CHAINS):
                last = case.now
                if regs.pending(chain, last):
                    raise ValueError("commit still pending")
                regs.write(a("COMMIT", chain), chain % 3)
            case.skip_to(last + LATE_VISIBLE + 1)
            regs.read(status)
        regs.write(status | index & 3, pattern)
        regs.read(status)
    regs.write(status, MAX32, strb=0x8)
    regs.read(status)

    # Bypass cleared once the active bank of chain 0 is loaded, the shift refused meanwhile.
    # Entry 0 of every table is enough, because the input stays zero.
    act = a("ACT_CTRL", 0)
    regs.write(act, h.SBD_ACT_CTRL_BYPASS)
    regs.write(a("TBL_GAIN"), 0)
    for table in range(8):
        regs.write(a("TBL_ADDR"), table << h.SBD_TBL_ADDR_TABLE_SHIFT)
        regs.write(a("TBL_SLOPE"), 0)
    cycle = case.now
    regs.write(a("COMMIT", 0), 0)
    case.skip_to(cycle + 6)
    regs.read(a("ACT_STATUS", 0))
    for value in (0x00, 0x10, 0x11, 0x10, 0x00, 0x01, 0x11, 0x10, 0x01):
        regs.write(act, value)
        regs.read(act)
    regs.read(a("ACT_STATUS", 0))

    # Address decode: no hole and no alias above the map answers or changes anything
    mapped = regs.registers()
    for word in range(0, 0x500, 4):
        if word not in regs.map:
            regs.write(word, MAX32)
            regs.read(word | 3)
    for addr in mapped:
        for bit in range(8, 16):
            alias = addr ^ 1 << bit
            if alias not in regs.map and alias >= 0x500:
                regs.write(alias, ~(regs.value[addr] or 0))
                regs.read(alias)

    regs.sweep()
    regs.read(a("SEQ_STATUS"))

    return finish_trimmed(case)


def apb_in_reset():
    """APB writes with PSEL and PENABLE high in reset change nothing."""
    case = Case(6000, 32)
    regs = Registers(case)
    h = regs.h
    a = regs.addr
    writable = [addr for addr in regs.registers() if SPEC[regs.map[addr][0]][0] != "RO"]

    # Away from the reset values first, so that a write in reset is told from a kept value
    def dirty():
        for addr in writable:
            name, _ = regs.map[addr]
            if name in ("COMMIT", "SEQ_CMD", "PULSE_DATA", "MEM_DATA", "TBL_SLOPE"):
                continue
            regs.write_signature(addr)
        regs.write(a("PULSE_ADDR"), 0)
        regs.write(a("PULSE_DATA"), 0x12345678)
        regs.write(a("TBL_ADDR"), 0x3000)
        regs.write(a("TBL_SLOPE"), 0x0001FFFF)
        regs.write(a("COMMIT_BEAT", 1), 0)
        regs.write(a("COMMIT", 1), 1)

    # Writes that would each change a register in reset, some held for several cycles
    forced = {"SEQ_CMD": h.SBD_SEQ_CMD_INIT, "COMMIT": 1, "IRQ_STATUS": MAX32, "CFR_CTRL": 0x33,
              "ACT_CTRL": 0x70}

    def in_reset(start, length, chosen, hold):
        at = start + 1
        placed = 0
        for index, addr in enumerate(chosen):
            name, _ = regs.map[addr]
            reset = SPEC[name][1]
            data = 0xA5A5A5A5 if reset is None else ~reset
            if name in forced:
                data = forced[name]
            if name == "SEQ_CMD" and index % 2:
                data = h.SBD_SEQ_CMD_START
            held = hold if index % 3 == 2 else 1
            if at + held > start + length:
                break
            case.write_in_reset(addr, data, at, held)
            at += held + 1
            placed += 1
        return placed

    dirty()
    regs.sweep()
    remaining = list(writable)
    rounds = [(40, 1), (40, 3), (24, 5), (60, 2), (80, 1), (80, 4)]
    for length, hold in rounds:
        if not remaining:
            break
        start = case.now + 2
        regs.reset(start, length)
        done = in_reset(start, length, remaining, hold)
        remaining = remaining[done:]
        regs.sweep()
        case.skip_to(case.now + 20)
        regs.read(a("SEQ_STATUS"))
        dirty()
    if remaining:
        raise AssertionError(f"{len(remaining)} registers not written in reset")

    # Short resets with the write held to the last reset cycle
    for addr, data, length in ((a("IRQ_ENABLE"), MAX32, 6), (a("ACT_TAPS", 3), 0, 3)):
        start = case.now + 2
        regs.reset(start, length)
        case.write_in_reset(addr, data, start + 1, length - 1)
        regs.sweep()
    regs.write(a("PULSE_ADDR"), 0)
    regs.read(a("PULSE_DATA"))

    return finish_trimmed(case)


def apb_held_reset():
    """Transfers held through resets of 1 to 4 cycles complete with one wait state."""
    case = Case(3200, 34)
    regs = Registers(case)
    a = regs.addr
    late_bits = 0xF << LATE_COMMIT_SHIFT

    # Each transfer as (before the reset, held through it, after it)
    def nothing():
        pass

    def held_write(name, data, chain=None, strb=0xF):
        return lambda setup: regs.write(a(name, chain), data, strb=strb, setup=setup)

    def held_read(name, chain=None):
        return lambda setup: regs.read(a(name, chain), setup=setup)

    def read_back(name, chain=None):
        return lambda: regs.read(a(name, chain))

    def enable_seen():
        regs.read(a("IRQ_ENABLE"))
        regs.write(a("COMMIT", 0), 0)
        case.skip_to(case.now + LATE_VISIBLE)
        regs.read(a("IRQ_STATUS"))

    def commit_seen():
        regs.read(a("ACT_STATUS", 3))
        case.skip_to(case.now + LATE_VISIBLE)
        regs.read(a("IRQ_STATUS"))

    def memory_read():
        regs.read(a("MEM_DATA"))
        regs.read(a("MEM_ADDR"))

    transfers = [
        (nothing, held_write("IRQ_ENABLE", 0x5 | late_bits), enable_seen),
        (nothing, held_write("CFR_THR1", 0x1234, 2), read_back("CFR_THR1", 2)),
        (nothing, held_write("SETTLE", 77), read_back("SETTLE")),
        (nothing, held_write("GAIN_LIMIT", 1000, 1), read_back("GAIN_LIMIT", 1)),
        (nothing, held_write("SEQ_CTRL", 0x5F30), read_back("SEQ_CTRL")),
        (nothing, held_write("TBL_SLOPE", 0x0001FFFF), read_back("TBL_ADDR")),
        (nothing, held_write("PULSE_DATA", 0x00340012), read_back("PULSE_ADDR")),
        (nothing, held_write("COMMIT", 1, 3), commit_seen),
        (nothing, held_write("IRQ_ENABLE", 0x1F, strb=0x7), read_back("IRQ_ENABLE")),
        (nothing, held_write("ID", 0), read_back("ID")),
        (nothing, held_write("MEM_DATA", 0x1555), read_back("MEM_ADDR")),
        (nothing, held_write("MEM_ADDR", MEM_COEF << 16 | 2 << 20 | 47), memory_read),
        (lambda: regs.write(a("IRQ_ENABLE"), MAX32), held_read("IRQ_ENABLE"), nothing),
        (lambda: regs.write(a("SETTLE"), 99), held_read("SETTLE"), nothing),
        (nothing, held_read("ID"), nothing),
        (nothing, held_read("BEAT_COUNT"), nothing),
        (nothing, held_read("IRQ_STATUS"), nothing),
        (nothing, held_read("MEM_DATA"), read_back("MEM_ADDR")),
        (nothing, held_read("PULSE_DATA"), read_back("PULSE_ADDR")),
        (nothing, lambda setup: case.read(UNMAPPED, 0, err=True, setup=setup), nothing),
    ]

    # Set up in the cycle before the reset, or in any reset cycle but the last
    for length in range(1, 5):
        for position in range(length):
            for before, held, after in transfers:
                before()
                start = case.now + 1
                regs.reset(start, length)
                held(start - 1 + position)
                after()
    return finish_trimmed(case)


def apb_held_sweep(length):
    """Transfers held through a reset of the given length, set up in the cycle before it
    and in every reset cycle, each followed by a read of every register."""
    case = Case(60000, 40 + length)
    regs = Registers(case)
    a = regs.addr
    if UNMAPPED in regs.map:
        raise AssertionError(f"{UNMAPPED:#05x} is no longer a gap in the register map")

    # Reads of registers changed before the reset, writes, refused transfers and a late commit
    def transfers(chain):
        return [
            ("W", a("IRQ_ENABLE"), 0x5, 0xF),
            ("R", a("IRQ_ENABLE"), None, None),
            ("W", a("CFR_THR1", chain), 0x1234 + 0x111 * chain, 0xF),
            ("R", a("CFR_THR1", chain), None, None),
            ("W", a("SETTLE"), 77, 0xF),
            ("R", a("SETTLE"), None, None),
            ("W", a("MU"), 0x2345, 0xF),
            ("R", a("RETRY"), None, None),
            ("R", a("ID"), None, None),
            ("R", a("BEAT_COUNT"), None, None),
            ("W", a("ID"), 0, 0xF),
            ("W", a("CFR_THR2", chain), 0x0101, 0x3),
            ("R", UNMAPPED, None, None),
            ("W", a("COMMIT", chain), chain % 3, 0xF),
        ]

    # Registers away from their reset values, so that a read decoded before the reset shows
    def dirty(chain):
        regs.write(a("IRQ_ENABLE"), 0x1F0F0)
        regs.write(a("CFR_THR1", chain), 0x4321)
        regs.write(a("CFR_THR2", chain), 0x5432)
        regs.write(a("SETTLE"), 300)
        regs.write(a("MU"), 0x1111)
        regs.write(a("RETRY"), 0x00200002)

    # Set up in the last reset cycle the transfer has no wait state, and serves as a control
    for position in range(-1, length):
        chain = (position + 1) % CHAINS
        control = position == length - 1
        for kind, addr, data, strb in transfers(chain):
            name = regs.map.get(addr, (None,))[0]
            # The read data of a transfer set up in a one-cycle reset is taken before the
            # registers clear, so only writes go there
            if kind == "R" and control and length == 1:
                continue
            dirty(chain)
            start = case.now + 2
            regs.reset(start, length)
            setup = start + position
            if control:
                case.first_after_reset()
                setup = None
            if kind == "W":
                regs.write(addr, data, strb=strb, setup=setup)
            else:
                regs.read(addr, setup=setup)

            # A commit shows the cycle of the write, in ACT_STATUS at once and LATE_COMMIT later
            if name == "COMMIT":
                regs.read(a("ACT_STATUS", chain))
                regs.read(a("IRQ_STATUS"))
                case.skip_to(case.now + LATE_VISIBLE + 1)
            elif kind == "W" and addr in regs.map and SPEC[name][0] == "RW":
                regs.read(addr)
            regs.sweep()
    return finish_trimmed(case)


def apb_held_sweep_1():
    """Transfers held through a one-cycle reset, with every register read after each."""
    return apb_held_sweep(1)


def apb_held_sweep_2():
    """Transfers held through a two-cycle reset, with every register read after each."""
    return apb_held_sweep(2)


def apb_held_sweep_3():
    """Transfers held through a three-cycle reset, with every register read after each."""
    return apb_held_sweep(3)


def apb_held_sweep_4():
    """Transfers held through a four-cycle reset, with every register read after each."""
    return apb_held_sweep(4)


def late_commit_clear():
    """LATE_COMMIT cleared by W1C one cycle before, in and one cycle after the cycle of its event."""
    case = Case(400, 33)
    regs = Registers(case)
    a = regs.addr
    status = a("IRQ_STATUS")
    regs.write(a("IRQ_ENABLE"), 0xF << LATE_COMMIT_SHIFT)
    for chain in range(CHAINS):
        regs.write(a("COMMIT_BEAT", chain), 0)
    for chain in range(CHAINS):
        bit = 1 << (LATE_COMMIT_SHIFT + chain)
        for lead in (1, 2, 3):
            for stale in (False, True):
                if not stale:
                    regs.write(status, MAX32)
                commit = case.now
                regs.write(a("COMMIT", chain), chain % 3)
                case.skip_to(commit + lead)
                regs.write(status, bit)
                regs.read(status)
                case.skip_to(commit + 6)
    regs.write(status, MAX32)
    regs.read(status)
    return case.finish()


def late_commit_reset():
    """A late commit written in the cycle before a one-cycle reset is dropped on every chain."""
    case = Case(300, 34)
    regs = Registers(case)
    a = regs.addr
    for chain in range(CHAINS):
        cycle = regs.case.now
        regs.write(a("COMMIT", chain), chain % 3)
        regs.reset(cycle + 1, 1)
        regs.read(a("ACT_STATUS", chain))
        regs.read(a("IRQ_STATUS"))

    # A late commit after the resets still raises its bit
    cycle = case.now
    regs.write(a("COMMIT", 3), 0)
    case.skip_to(cycle + LATE_VISIBLE + 1)
    regs.read(a("ACT_STATUS", 3))
    regs.read(a("IRQ_STATUS"))
    return finish_trimmed(case)


CASES = [
    ("dir_register_walk", register_walk),
    ("dir_apb_in_reset", apb_in_reset),
    ("dir_apb_held_reset", apb_held_reset),
    ("dir_late_commit_clear", late_commit_clear),
    ("dir_late_commit_reset", late_commit_reset),
    ("dir_apb_held_sweep_1", apb_held_sweep_1),
    ("dir_apb_held_sweep_2", apb_held_sweep_2),
    ("dir_apb_held_sweep_3", apb_held_sweep_3),
    ("dir_apb_held_sweep_4", apb_held_sweep_4),
]
