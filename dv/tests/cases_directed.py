"""Directed top-level cases: bank swaps, bypass, TDD, CFR peaks and drops, APB rules, reset."""
import numpy as np

from sbd_model import SbdModel

CHAINS = 4
LANES = 3
DP_LAT = 148
NAME_OFS = 137
GAIN_UNITY = 24167
MAX32 = 0xFFFFFFFF

# Global registers
ID = 0x000
BEAT_COUNT = 0x004
IRQ_STATUS = 0x008
IRQ_ENABLE = 0x00C
TBL_ADDR = 0x010
TBL_GAIN = 0x014
TBL_SLOPE = 0x018
PULSE_ADDR = 0x020
PULSE_DATA = 0x024

# Chain register offsets
CFR_CTRL = 0x00
CFR_THR1 = 0x04
CFR_THR2 = 0x08
CFR_GAIN1 = 0x0C
CFR_GAIN2 = 0x10
CFR_DROP1 = 0x14
CFR_DROP2 = 0x18
CFR_RESID = 0x1C
ACT_CTRL = 0x20
ACT_TAPS = 0x24
ACT_STATUS = 0x28
COMMIT_BEAT = 0x2C
COMMIT = 0x30

# Table entries loaded by the cases, enough for |x| below 8192 with shift 0
ENTRIES = 4

# Bank status values (ACT_STATUS)
BOTH_LOADED = 0b1100


def reg(chain, offset):
    return 0x100 * (chain + 1) + offset


def word(value):
    return (int(value[0]) & 0xFFFF) | (int(value[1]) & 0xFFFF) << 16


def sat16(value):
    return max(-32768, min(32767, value))


class Case:
    """Stimulus, APB commands and the spec values they must return."""

    def __init__(self, cycles, seed, init_reset=None):
        self.cycles = cycles
        self.init_reset = init_reset
        self.tvalid = np.zeros((cycles, CHAINS), bool)
        self.tdata = np.zeros((cycles, CHAINS, LANES, 2), np.int64)
        self.cmds = []
        self.expected = {}
        self.bounds = []
        self.checks = []
        self.rng = np.random.default_rng(seed)
        self.now = 1
        self.tbl_gain = 0
        self.tbl_slope = 0
        self.epoch = 0
        self.reset_length = 0
        self.bus_end = -1

    # APB commands, at least two cycles apart and in cycle order

    def skip_to(self, cycle):
        self.now = max(self.now, cycle)

    def _place(self, at):
        if at is not None:
            if at < self.now:
                raise ValueError(f"APB command at {at} before cycle {self.now}")
            self.now = at
        cycle = self.now
        self.now += 2
        self.bus_end = cycle
        return cycle

    def _hold(self, setup):
        """Access cycles before the last of a transfer set up in cycle setup and held
        through the last reset, which completes in the second cycle after that reset."""
        if setup is None:
            return ()
        start = self.epoch - self.reset_length
        if self.reset_length == 0 or not start - 1 <= setup <= self.epoch - 2:
            raise ValueError(f"setup phase at {setup} is not held through the reset "
                             f"{start}..{self.epoch - 1}")
        if setup <= self.bus_end or self.now != self.epoch + 1:
            raise ValueError(f"held transfer set up at {setup} overlaps another command")
        return (self.epoch - setup,)

    def write(self, addr, data, strb=0xF, err=False, at=None, setup=None):
        hold = self._hold(setup)
        cycle = self._place(at)
        self.expected[len(self.cmds)] = (None, 0, err)
        self.cmds.append(("W", cycle, addr, data & MAX32, strb) + hold)
        return cycle

    def read(self, addr, value=None, err=False, mask=MAX32, at=None, setup=None):
        hold = self._hold(setup)
        cycle = self._place(at)
        self.expected[len(self.cmds)] = (value, mask, err)
        if mask == MAX32 and not hold:
            self.cmds.append(("R", cycle, addr))
        else:
            self.cmds.append(("R", cycle, addr, mask) + hold)
        return cycle

    def read_beat_count(self):
        cycle = self.now
        return self.read(BEAT_COUNT, (cycle - 1 - self.epoch) & MAX32)

    def first_after_reset(self):
        """Place the next transfer in the first cycle after the last reset, with its
        setup phase in the last reset cycle. For the first command that is cycle 0,
        after the power-on reset."""
        if not self.cmds and self.now == 1:
            self.now = 0
            return
        if self.reset_length == 0 or self.now != self.epoch + 1 or self.cmds[-1][0] != "RST":
            raise ValueError(f"no reset ends just before cycle {self.now}")
        self.now = self.epoch

    def reset(self, cycle, length):
        if cycle < self.now - 1:
            raise ValueError(f"reset at {cycle} overlaps an APB command")
        self.cmds.append(("RST", cycle, length))
        self.now = cycle + length + 1
        self.epoch = cycle + length
        self.reset_length = length

    # Transmit stimulus

    def noise(self, chains, start, stop, radius):
        n = stop - start
        for k in chains:
            r = radius * np.sqrt(self.rng.random((n, LANES)))
            a = 2 * np.pi * self.rng.random((n, LANES))
            self.tdata[start:stop, k, :, 0] = np.round(r * np.cos(a))
            self.tdata[start:stop, k, :, 1] = np.round(r * np.sin(a))
            self.tvalid[start:stop, k] = True

    def put(self, chain, sample, value):
        beat, lane = divmod(sample, LANES)
        self.tdata[beat, chain, lane] = value
        self.tvalid[beat, chain] = True

    def gap(self, chain, start, stop):
        self.tvalid[start:stop, chain] = False

    def stream(self, chain):
        """Accepted input samples of a chain as (3N, 2), zero where not accepted."""
        accepted = self.tvalid[:, chain].copy()
        accepted[0] = False
        for cmd in self.cmds:
            if cmd[0] == "RST":
                accepted[cmd[1]:cmd[1] + cmd[2] + 1] = False
        x = np.where(accepted[:, None, None], self.tdata[:, chain], 0)
        return x.reshape(-1, 2)

    # Model run and the checks that do not come from the model

    def write_in_reset(self, addr, data, at, length=1, strb=0xF):
        """A write in reset, set up in cycle at - 1, with PSEL and PENABLE high for length cycles.

        Every cycle must lie inside the last reset, and the model never sees the write.
        """
        start, stop = self.epoch - self.reset_length, self.epoch
        if self.reset_length == 0 or at - 1 < start or at + length > stop:
            raise ValueError(f"write in reset at {at} is not inside the reset {start}..{stop - 1}")
        if self.cmds[-1][0] == "WRST" and at - 1 <= self.cmds[-1][1] + self.cmds[-1][5] - 1:
            raise ValueError(f"write in reset at {at} overlaps the one before")
        self.cmds.append(("WRST", at, addr, data & MAX32, strb, length))
        self.bus_end = at + length - 1

    def finish(self):
        model = [index for index, c in enumerate(self.cmds) if c[0] != "WRST"]
        result = SbdModel().run(self.tvalid, self.tdata,
                                [self.cmds[i][:3] if self.cmds[i][0] == "R" else self.cmds[i][:5]
                                 for i in model], self.init_reset)
        answers = dict(zip(model, result["apb"]))
        result["apb"] = [answers.get(index) for index in range(len(self.cmds))]
        for index, (value, mask, err) in self.expected.items():
            kind, cycle, addr = self.cmds[index][:3]
            rdata, slverr = result["apb"][index]
            if bool(slverr) != err:
                raise AssertionError(f"{kind} {addr:#05x} at {cycle}: model pslverr "
                                     f"{int(slverr)}, spec {int(err)}")
            if value is not None and (rdata is None or (rdata ^ value) & mask):
                raise AssertionError(f"R {addr:#05x} at {cycle}: model {rdata}, "
                                     f"spec {value:#x}")
        for check in self.checks:
            check(result)
        return self.tvalid, self.tdata, self.cmds, self.bounds


# Register sequences

def load_tables(case, chain, tables):
    """Write entries 0 .. E-1 of all eight tables into the shadow bank."""
    for t in range(8):
        case.write(TBL_ADDR, chain << 12 | t << 6)
        for entry in tables[t]:
            gain = word(entry[0])
            if gain != case.tbl_gain:
                case.write(TBL_GAIN, gain)
                case.tbl_gain = gain
            case.write(TBL_SLOPE, word(entry[1]))
            case.tbl_slope = word(entry[1])


def load_pulse(case, chain, pulse):
    case.write(PULSE_ADDR, chain << 12)
    for tap in pulse:
        case.write(PULSE_DATA, word(tap))


def commit(case, chain, lane, ahead=None, beat=None, err=False):
    """COMMIT_BEAT then COMMIT, returns the COMMIT cycle and the cycle named by the point.

    The point is given either as a beat count (beat) or relative to the COMMIT cycle.
    """
    cycle = case.now + 2
    if beat is None:
        beat = (cycle - case.epoch + ahead) & MAX32
    case.write(reg(chain, COMMIT_BEAT), beat)
    case.write(reg(chain, COMMIT), lane, err=err)
    return cycle, case.epoch + beat


def status_read(case, chain, at, commit_cycle, swap, old_bank, loaded=BOTH_LOADED):
    """ACT_STATUS read around a swap at beat swap, from the timing rule of the spec."""
    setup = at - 1
    bank = old_bank if setup < swap + 1 else 1 - old_bank
    pending = commit_cycle + 1 <= setup <= swap + 3
    case.read(reg(chain, ACT_STATUS), bank | pending << 1 | loaded, at=at)


def first_bank(case, tables):
    """Load bank 1 of every chain, swap to it and check the status."""
    for k, chain_tables in enumerate(tables):
        load_tables(case, k, chain_tables)
    points = [commit(case, k, 0, ahead=3)[1] for k in range(CHAINS)]
    case.skip_to(max(points) + 5)
    for k in range(CHAINS):
        case.read(reg(k, ACT_STATUS), 0b1001)


def cfr_setup(case, chain, ctrl, thr1=None, thr2=None, gain1=None, gain2=None):
    for offset, value in ((CFR_THR1, thr1), (CFR_THR2, thr2),
                          (CFR_GAIN1, gain1), (CFR_GAIN2, gain2)):
        if value is not None:
            case.write(reg(chain, offset), value)
    if ctrl & 0x30:
        case.write(reg(chain, CFR_CTRL), ctrl & 0x30)
    return case.write(reg(chain, CFR_CTRL), ctrl)


# Tables and pulse

def const_tables(gains):
    """Flat tables, gains[t] = (I, Q) in Q2.14, zero slopes."""
    tables = np.zeros((8, ENTRIES, 2, 2), np.int64)
    for t, gain in enumerate(gains):
        tables[t, :, 0] = gain
    return tables


def smooth_tables(rng, main=16384):
    """Linear gain curves with a main table 0 and small memory terms."""
    tables = np.zeros((8, ENTRIES, 2, 2), np.int64)
    entry = np.arange(ENTRIES + 1)
    for t in range(8):
        if t == 0:
            start = main * rng.uniform(0.8, 1.1) * np.exp(1j * rng.uniform(-0.5, 0.5))
        else:
            start = complex(*rng.uniform(-1500, 1500, 2))
        step = complex(*rng.uniform(-300, 300, 2))
        curve = np.round(start + step * entry)
        gain = np.stack([curve.real, curve.imag], axis=1).astype(np.int64)
        tables[t, :, 0] = gain[:-1]
        tables[t, :, 1] = gain[1:] - gain[:-1]
    return tables


def cfr_pulse(twist=0.0):
    """128-tap windowed sinc for the 200 MHz band, tap 64 = 32767, rotated by twist per tap."""
    n = np.arange(128) - 64
    h = np.sinc(2 * 100e6 / 983.04e6 * n) * np.kaiser(129, 6.0)[:128]
    h = 32767 * h * np.exp(1j * twist * n)
    return np.stack([np.round(h.real), np.round(h.imag)], axis=1).astype(np.int64)


def load_cfr_pulse(case, chains=range(CHAINS)):
    pulse = cfr_pulse()
    for chain in chains:
        load_pulse(case, chain, pulse)
    return pulse


# Reference values taken from the design description

def spec_alpha(I, Q, T, g):
    X, Y = I << 2, Q << 2
    flip = X < 0
    if flip:
        X, Y = -X, -Y
    turns = []
    for i in range(16):
        turns.append(Y >= 0)
        if Y >= 0:
            X, Y = X + (Y >> i), Y - (X >> i)
        else:
            X, Y = X - (Y >> i), Y + (X >> i)
    X, Y = max(X - ((T * 107922 + (1 << 13)) >> 14), 0), 0
    for i, turn in enumerate(turns):
        if turn:
            X, Y = X - (Y >> i), Y + (X >> i)
        else:
            X, Y = X + (Y >> i), Y - (X >> i)
    if flip:
        X, Y = -X, -Y
    return (X * g + (1 << 17)) >> 18, (Y * g + (1 << 17)) >> 18


def spec_isolated(x, T, g, h64):
    """Stage output at an isolated peak x, or x itself when it does not qualify."""
    I, Q = int(x[0]), int(x[1])
    if I * I + Q * Q <= T * T:
        return I, Q
    aI, aQ = spec_alpha(I, Q, T, g)
    sI = aI * int(h64[0]) - aQ * int(h64[1])
    sQ = aI * int(h64[1]) + aQ * int(h64[0])
    return sat16((I * 32768 - sI + (1 << 14)) >> 15), sat16((Q * 32768 - sQ + (1 << 14)) >> 15)


def spec_qualified(p, T, W):
    n = len(p)
    at = lambda i: int(p[i]) if 0 <= i < n else 0
    return [at(i) > T * T
            and all(at(i) > at(i - k) for k in range(1, W + 1))
            and all(at(i) >= at(i + k) for k in range(1, W + 1))
            for i in range(n)]


def spec_drops(x, T, W, first_block, last_block):
    """Drop count of a stage searching x (raw stage input) in blocks first .. last - 1."""
    p = x[:, 0] * x[:, 0] + x[:, 1] * x[:, 1]
    q = spec_qualified(p, T, W)
    free_from = [0] * 6
    drops = 0
    for j in range(first_block, min(last_block, len(q) // 6)):
        count = sum(q[6 * j:6 * j + 6])
        if not count:
            continue
        gen = next((g for g in range(6) if free_from[g] <= j), None)
        if gen is None:
            drops += count
        else:
            free_from[gen] = j + 26
            drops += count - 1
    return drops


def spec_actuator(x, taps, shift, gain, slope):
    """Actuator output of one bank from the design description, x (S, 2), no bypass."""
    out = np.zeros_like(x)
    p = x[:, 0] * x[:, 0] + x[:, 1] * x[:, 1]
    saturated = np.zeros(len(x), bool)
    at = lambda n: x[n] if n >= 0 else (0, 0)
    for n in range(len(x)):
        sums = [[0, 0] for _ in range(4)]
        for t in range(8):
            m, l = taps >> 4 * t & 3, taps >> 4 * t + 2 & 3
            v = int(p[n - l]) << shift if n - l >= 0 else 0
            i, f = (63, 1023) if v >= 1 << 30 else (v >> 24, v >> 14 & 1023)
            for part in (0, 1):
                sums[m][part] += (int(gain[t][i][part]) * 1024
                                  + f * int(slope[t][i][part]) + 512) >> 10
        acc_i = acc_q = 0
        for m in range(4):
            a_i, a_q = (max(-(1 << 17), min((1 << 17) - 1, v)) for v in sums[m])
            x_i, x_q = (int(v) for v in at(n - m))
            acc_i += a_i * x_i - a_q * x_q
            acc_q += a_i * x_q + a_q * x_i
        raw = ((acc_i + (1 << 13)) >> 14, (acc_q + (1 << 13)) >> 14)
        out[n] = (sat16(raw[0]), sat16(raw[1]))
        saturated[n] = tuple(out[n]) != raw
    return out, saturated


def apb_value(result, case, cycle, addr):
    for index, cmd in enumerate(case.cmds):
        if cmd[0] == "R" and cmd[1] == cycle and cmd[2] == addr:
            return result["apb"][index][0]
    raise KeyError((cycle, addr))


def require(condition, message):
    if not condition:
        raise AssertionError(message)


# Cases

IDENTITY = [(16384, 0)] + [(0, 0)] * 7
FLAT = [(12000, 5000), (1500, -800), (-500, 0), (0, 250),
        (-900, 400), (300, 200), (0, 0), (0, 0)]


def bank_swap():
    """Bank swaps at lanes 0, 1 and 2 and late commits on every chain."""
    case = Case(2500, 1)
    case.noise(range(CHAINS), 0, case.cycles, 7000)
    first = [const_tables(IDENTITY)] + [smooth_tables(case.rng) for _ in range(3)]
    second = [const_tables(FLAT)] + [smooth_tables(case.rng) for _ in range(3)]

    first_bank(case, first)
    for k in range(CHAINS):
        load_tables(case, k, second[k])
    for k in range(CHAINS):
        case.read(reg(k, ACT_STATUS), 0b1101)
    bypass_write = [case.write(reg(k, ACT_CTRL), 0) for k in range(CHAINS)]
    case.write(IRQ_ENABLE, 0xF000)
    case.skip_to(case.now + 20)

    # First round: the earliest point, lanes 1 and 2, and a point one sample too early
    swaps = {}
    C, n = commit(case, 0, 0, ahead=1)
    swaps[0] = [(n, 0)]
    for at in (C + 2, C + 4, C + 6):
        status_read(case, 0, at, C, n, 1)
    case.skip_to(case.now + 10)
    C, n = commit(case, 1, 1, ahead=20)
    swaps[1] = [(n, 1)]
    for at in (n + 1, n + 3, n + 5):
        status_read(case, 1, at, C, n, 1)
    C, n = commit(case, 2, 2, ahead=9)
    swaps[2] = [(n, 2)]
    for at in (n, n + 2, n + 4):
        status_read(case, 2, at, C, n, 1)
    C, n = commit(case, 3, 2, ahead=0)
    swaps[3] = [(C + 1, 0)]
    for at in (C + 2, C + 4, C + 6):
        status_read(case, 3, at, C, C + 1, 1)
    case.skip_to(case.now + 10)
    case.read(IRQ_STATUS, 0x8000)
    case.write(IRQ_STATUS, 0x8000)
    case.read(IRQ_STATUS, 0)
    case.skip_to(case.now + 40)

    # Second round: a point far in the past, points just over and under 2^31 ahead
    C, _ = commit(case, 0, 1, beat=5)
    swaps[0].append((C + 1, 0))
    C, _ = commit(case, 1, 2, ahead=(1 << 31) + 1000)
    swaps[1].append((C + 1, 0))
    C, _ = commit(case, 2, 0, ahead=(1 << 31) - 1000)
    case.write(reg(2, COMMIT), 1, err=True)
    case.write(TBL_ADDR, 2 << 12 | 5)
    case.write(TBL_SLOPE, 0x12345678, err=True)
    case.read(TBL_ADDR, 2 << 12 | 5)
    case.read(reg(2, ACT_STATUS), 0b1110)
    C, n = commit(case, 3, 1, ahead=30)
    swaps[3].append((n, 1))
    for at in (n, n + 2, n + 4):
        status_read(case, 3, at, C, n, 0)
    case.skip_to(case.now + 10)
    case.read(IRQ_STATUS, 0x3000)
    case.write(IRQ_STATUS, 0x3000, strb=0x7, err=True)
    case.read(IRQ_STATUS, 0x3000)
    case.write(IRQ_STATUS, 0xFFFF3000)
    case.read(IRQ_STATUS, 0)

    case.skip_to(case.cycles - 60)
    for k, value in enumerate((0b1101, 0b1101, 0b1110, 0b1101)):
        case.read(reg(k, ACT_STATUS), value)
    case.read(IRQ_STATUS, 0)

    # Chain 0 output from its own reference, first tables until the first swap point
    def check(result):
        x = case.stream(0)
        outs = [spec_actuator(x, 0x76543210, 0, t[:, :, 0], t[:, :, 1])[0]
                for t in (first[0], second[0])]
        starts = [3 * (n - NAME_OFS) + lane for n, lane in swaps[0]]
        swapped = np.searchsorted(starts, np.arange(len(x)), side="right") % 2
        z = np.where(swapped[:, None] == 1, outs[1], outs[0])
        bypassed = 3 * (bypass_write[0] + 1 - NAME_OFS)
        z[:bypassed] = x[:bypassed]
        z = z.reshape(-1, LANES, 2)[:case.cycles - DP_LAT]
        require(np.array_equal(result["dac_data"][DP_LAT:, 0], z),
                "chain 0 model output differs from the actuator reference")
    case.checks.append(check)
    return case.finish()


def bypass_switch():
    """Bypass toggled in traffic, and the pslverr rules of ACT_CTRL and ACT_TAPS."""
    case = Case(2300, 2)
    case.noise([0, 1, 3], 0, case.cycles, 7000)
    case.noise([2], 0, case.cycles, 4000)
    ctrl = lambda k: reg(k, ACT_CTRL)

    case.write(ctrl(0), 0, err=True)
    case.write(ctrl(0), 0x10, err=True)
    case.read(ctrl(0), 0x1)
    for k in range(CHAINS):
        load_tables(case, k, smooth_tables(case.rng))
    case.write(ctrl(1), 0, err=True)
    case.read(reg(1, ACT_STATUS), 0b1000)
    points = [commit(case, k, 0, ahead=3)[1] for k in range(CHAINS)]
    case.skip_to(max(points) + 5)

    case.write(ctrl(0), 0)
    case.write(ctrl(1), 0)
    case.write(ctrl(2), 0x20, err=True)
    case.write(ctrl(2), 0x21)
    case.read(reg(2, ACT_STATUS), 0b0001)
    case.write(ctrl(2), 0x20, err=True)
    case.write(reg(3, ACT_TAPS), 0x76543210)
    case.read(reg(3, ACT_STATUS), 0b0001)
    case.write(ctrl(3), 0, err=True)
    load_tables(case, 3, smooth_tables(case.rng))
    case.read(reg(3, ACT_STATUS), 0b0101)
    case.write(ctrl(3), 0, err=True)
    load_tables(case, 2, smooth_tables(case.rng, main=12000))
    points = [commit(case, k, 1, ahead=5)[1] for k in (2, 3)]
    case.skip_to(max(points) + 5)
    case.read(reg(2, ACT_STATUS), 0b0100)
    case.write(ctrl(3), 0)
    case.write(ctrl(2), 0x20)
    case.skip_to(case.now + 30)

    # Fast toggling on chain 0, slow on chain 1, with the refused writes while clear
    for value in (1, 0, 1, 0, 1, 1, 0):
        case.write(ctrl(0), value)
    case.write(reg(0, ACT_TAPS), 0x01234567, err=True)
    case.write(ctrl(0), 0x10, err=True)
    case.write(ctrl(0), 0x11, err=True)
    case.write(ctrl(0), 0x00)
    case.write(ctrl(0), 0xFFFFFF8E)
    case.read(ctrl(0), 0x00)
    case.read(reg(0, ACT_TAPS), 0x76543210)
    for value in (1, 0, 1, 0):
        case.write(ctrl(1), value)
        case.skip_to(case.now + 37)
    for value in (0x21, 0x20, 0x21, 0x20):
        case.write(ctrl(2), value)
        case.skip_to(case.now + 11)
    case.write(ctrl(2), 0x30, err=True)
    case.write(ctrl(2), 0x31, err=True)
    case.write(ctrl(3), 1)
    case.write(ctrl(3), 0)
    case.write(ctrl(3), 1)

    case.skip_to(case.cycles - 40)
    for k, value in enumerate((0x00, 0x00, 0x20, 0x01)):
        case.read(ctrl(k), value)
    for k, value in enumerate((0b1001, 0b1001, 0b0100, 0b0100)):
        case.read(reg(k, ACT_STATUS), value)
    return case.finish()


def tdd_cfr():
    """TDD gaps through CFR pulses of both stages, and actuator memory across gaps."""
    case = Case(2600, 3)
    load_cfr_pulse(case, range(3))
    load_tables(case, 3, smooth_tables(case.rng))
    points = [commit(case, 3, 0, ahead=3)[1]]
    case.skip_to(points[0] + 5)
    case.write(reg(3, ACT_CTRL), 0)
    load_tables(case, 3, smooth_tables(case.rng, main=13000))

    settings = [(0x03, 14000, 12000, None), (0x13, 16000, 13000, None),
                (0x23, 12000, 11000, 20000)]
    for k, (ctrl, thr1, thr2, gain1) in enumerate(settings):
        cfr_setup(case, k, ctrl, thr1, thr2, gain1)
        case.bounds.append((k, thr2))
    start = case.now + 4
    stop = case.cycles - 200
    case.noise(range(3), start, stop, 4000)
    case.noise([3], 60, stop, 7000)

    # Peaks every 30 beats, with gaps placed around them differently on each chain
    layouts = [
        [(3, 9), (-12, -4), (1, 2), (2, 60)],
        [(1, 6), (5, 11), (-30, -2), (1, 4)],
        [(1, 2), (10, 13), (-6, -1), (4, 5)],
    ]
    for k in range(3):
        for index, beat in enumerate(range(start + 20, stop - 40, 30)):
            lane = (index + k) % LANES
            amplitude = case.rng.uniform(18000, 26000)
            angle = case.rng.uniform(0, 2 * np.pi)
            value = (round(amplitude * np.cos(angle)), round(amplitude * np.sin(angle)))
            first, last = layouts[k][index % len(layouts[k])]
            case.gap(k, beat + first, beat + last)
            case.put(k, 3 * beat + lane, value)
            if index % 3 == 2:
                case.put(k, 3 * (beat + 5) + (lane + 1) % LANES,
                         (-value[1] * 9 // 10, value[0] * 9 // 10))
    # Chain 3 swaps banks at a point inside a gap and at the first beat after one
    for first, last in ((200, 203), (1100, 1140), (1700, 1701), (1900, 1930)):
        case.gap(3, first, last)
    commit(case, 3, 1, beat=1120 + NAME_OFS)
    case.skip_to(1120 + NAME_OFS + 5)
    commit(case, 3, 0, beat=1701 + NAME_OFS)

    case.skip_to(case.cycles - 40)
    for k in range(CHAINS):
        for offset in (CFR_DROP1, CFR_DROP2, CFR_RESID):
            case.read(reg(k, offset))
    case.read(IRQ_STATUS)
    return case.finish()


def isolated_peak():
    """Isolated peaks of either stage land within 4 LSB of the threshold."""
    case = Case(2700, 4)
    pulses = [cfr_pulse(), cfr_pulse(0.05), cfr_pulse(), cfr_pulse(-0.03)]
    for k in range(CHAINS):
        load_pulse(case, k, pulses[k])
    # chain: (ctrl, T1, T2, peak amplitudes)
    config = [
        (0x01, 16384, None, [30000, 46341, 16385, 20000, 40000, 17000]),
        (0x12, None, 12000, [20000, 30000, 12001, 45000, 15000, 25000]),
        (0x23, 20000, 15000, [24000, 29000, 20001, 26000, 28000, 22000]),
        (0x31, 6000, None, [7000, 46000, 6001, 12000, 30000, 9000]),
    ]
    for k, (ctrl, thr1, thr2, _) in enumerate(config):
        cfr_setup(case, k, ctrl, thr1, thr2)
    start = case.now + 2
    case.tvalid[start:case.cycles - DP_LAT, :] = True

    # Peaks in every block offset, in eight directions, 56 beats apart
    peaks = []
    corners = [(32767, 32767), (-32768, -32768), (16384, 0), (0, -12000)]
    corners = [corners if k != 2 else [(0, 29000), (-28000, 0), (20001, 0), (-15000, -16000)]
               for k in range(CHAINS)]
    for k, (ctrl, thr1, thr2, amplitudes) in enumerate(config):
        for index in range(12):
            sample = 6 * ((start + 6) // 2 + 28 * index) + (index + k) % 6
            angle = np.pi / 4 * (index + k) + 0.1 * k
            amplitude = amplitudes[index % len(amplitudes)]
            value = (round(amplitude * np.cos(angle)), round(amplitude * np.sin(angle)))
            value = tuple(max(-32768, min(32767, v)) for v in value)
            if index >= 8:
                value = corners[k][index - 8]
            case.put(k, sample, value)
            peaks.append((k, sample, value))

    def check(result):
        for k, sample, value in peaks:
            ctrl, thr1, thr2, _ = config[k]
            y = value
            h64 = pulses[k][64]
            for bit, T in ((1, thr1), (2, thr2)):
                if ctrl & bit:
                    y = spec_isolated(y, T, GAIN_UNITY, h64)
            beat, lane = divmod(sample, LANES)
            out = tuple(int(v) for v in result["dac_data"][beat + DP_LAT, k, lane])
            require(out == y, f"chain {k} peak {value} at sample {sample}: "
                    f"model {out}, reference {y}")
            T = thr2 if ctrl & 2 else thr1
            if value[0] ** 2 + value[1] ** 2 > min(t for t in (thr1, thr2) if t) ** 2:
                require(abs(np.hypot(*out) - T) <= 4,
                        f"chain {k} peak {value}: |y| = {np.hypot(*out):.1f}, T = {T}")
    case.checks.append(check)

    case.skip_to(case.cycles - 30)
    for k in range(CHAINS):
        case.read(reg(k, CFR_DROP1), 0)
        case.read(reg(k, CFR_DROP2))
    return case.finish()


def drop_pattern(case, chain, first_block, amplitude):
    """Blocks of one, three and two peaks, closer than a pulse, in every offset."""
    rng = case.rng

    def peak(block, offset, scale=1.0):
        angle = rng.uniform(0, 2 * np.pi)
        a = amplitude * scale
        case.put(chain, 6 * block + offset, (round(a * np.cos(angle)), round(a * np.sin(angle))))

    for i in range(12):
        peak(first_block + i, i % 6, rng.uniform(0.9, 1.2))
    block = first_block + 32
    for i in range(4):
        for n, offset in enumerate((0, 2, 4) if i % 2 == 0 else (1, 3, 5)):
            peak(block + i, offset, 1.0 + 0.05 * n + 0.02 * i)
    block += 4
    for i in range(8):
        for n, offset in enumerate(((0, 3), (1, 4), (2, 5))[i % 3]):
            peak(block + i, offset, 1.1 - 0.07 * n)
    block += 8 + 30
    for i in range(0, 16, 2):
        peak(block + i, 5, 1.0 + 0.01 * i)
        peak(block + i + 1, 0, 1.05 - 0.01 * i)
    return block + 16


def drops():
    """More peaks than generators, both stages, with the drop counters matched."""
    case = Case(2100, 5)
    load_cfr_pulse(case)
    config = [(0x01, 12000, None), (0x02, None, 12000), (0x03, 15000, 11000),
              (0x13, 14000, 10000)]
    for k, (ctrl, thr1, thr2) in enumerate(config):
        cfr_setup(case, k, ctrl, thr1, thr2)
        if ctrl & 2:
            case.bounds.append((k, thr2))
    start = case.now + 2
    first_block = start // 2 + 4
    case.tvalid[start:case.cycles - DP_LAT, :] = True
    for k in range(CHAINS):
        last = drop_pattern(case, k, first_block + k, 20000)
    require(2 * last + 120 < case.cycles - DP_LAT, "drop pattern does not fit")

    # Stage 1 drops of block j are visible from cycle 2j + 38
    j = first_block + 6
    for chain, at in ((0, 2 * j + 38), (0, 2 * j + 41), (2, 2 * j + 43)):
        thr1, window = config[chain][1], ((config[chain][0] >> 4) & 3) + 1
        visible = (at - 1 - 38) // 2 + 1
        case.read(reg(chain, CFR_DROP1), spec_drops(case.stream(chain), thr1, window, 0, visible),
                  at=at)

    case.skip_to(case.cycles - 40)
    for k in range(CHAINS):
        for offset in (CFR_DROP1, CFR_DROP2, CFR_RESID):
            case.read(reg(k, offset))
    case.read(IRQ_STATUS, 0x00F0, mask=0x01F0)

    def check(result):
        end = case.cycles - 40
        for k, (ctrl, thr1, thr2) in enumerate(config):
            x = case.stream(k)
            window = ((ctrl >> 4) & 3) + 1
            read = {off: apb_value(result, case, end + 2 * i + 6 * k, reg(k, off))
                    for i, off in enumerate((CFR_DROP1, CFR_DROP2, CFR_RESID))}
            if ctrl & 1:
                want = spec_drops(x, thr1, window, first_block - 4, 10 ** 6)
                require(read[CFR_DROP1] == want,
                        f"chain {k} CFR_DROP1 model {read[CFR_DROP1]}, spec {want}")
                require(want >= 12, f"chain {k} has only {want} stage 1 drops")
            if ctrl == 0x02:
                want = spec_drops(x, thr2, window, first_block - 4, 10 ** 6)
                got = read[CFR_DROP2] - read[CFR_RESID]
                require(got == want, f"chain {k} stage 2 drops model {got}, spec {want}")
            if ctrl & 2:
                require(read[CFR_DROP2] > read[CFR_RESID], f"chain {k} no stage 2 drop")
    case.checks.append(check)
    return case.finish()


def window_events(case, chain, first_sample, spacing, T):
    """Pairs of peaks 1 to 5 samples apart, larger first, second or tied, and edge powers.

    Tied samples are the same value turned by 90 degrees, so their powers are exactly equal.
    """
    a = int(T * 1.6)
    events = []
    for d in range(1, 6):
        for first, second in ((a, a + 900), (a + 900, a), (a, a)):
            events.append([(0, first), (d, second)])
    events.append([(0, a), (1, a), (2, a)])
    events.append([(0, (T, 0))])
    events.append([(0, (0, -T)), (4, (T, 1))])
    sample = first_sample
    for index, event in enumerate(events):
        angle = 0.7 * index
        tied = (round(a * np.cos(angle)), round(a * np.sin(angle)))
        for offset, amplitude in event:
            if isinstance(amplitude, tuple):
                value = amplitude
            elif amplitude == a:
                value = tied
                tied = (-tied[1], tied[0])
            else:
                value = (round(amplitude * np.cos(angle + offset)),
                         round(amplitude * np.sin(angle + offset)))
            case.put(chain, sample + index % 6 + offset, value)
        sample += spacing
    return sample


def windows():
    """Windows W = 1 to 4, stage 1 then stage 2, pairs of peaks in every offset."""
    case = Case(2300, 6)
    load_cfr_pulse(case)
    T = 10000
    for k in range(CHAINS):
        cfr_setup(case, k, k << 4 | 1, T, T)
    start = case.now + 2
    case.tvalid[start:case.cycles - DP_LAT, :] = True

    first_a = 3 * (start + 8)
    ends = [window_events(case, k, first_a + k, 72, T) for k in range(CHAINS)]
    switch = max(ends) // 3 + 110
    for k in range(CHAINS):
        case.write(reg(k, CFR_CTRL), k << 4 | 2, at=switch + 2 * k)
    first_b = 3 * (switch + 20)
    ends = [window_events(case, k, first_b + 2 * k, 72, T) for k in range(CHAINS)]
    require(max(ends) // 3 + 60 < case.cycles - DP_LAT, "window events do not fit")

    case.skip_to(case.cycles - 40)
    for k in range(CHAINS):
        for offset in (CFR_DROP1, CFR_DROP2, CFR_RESID):
            case.read(reg(k, offset))

    def check(result):
        end = case.cycles - 40
        for k in range(CHAINS):
            x = case.stream(k)
            W = k + 1
            drop1, drop2, resid = (apb_value(result, case, end + 6 * k + 2 * i,
                                             reg(k, off))
                                   for i, off in enumerate((CFR_DROP1, CFR_DROP2, CFR_RESID)))
            want1 = spec_drops(x, T, W, 0, (switch + 2 * k) // 2)
            want2 = spec_drops(x[3 * (switch + 10):], T, W, 0, 10 ** 6)
            require(drop1 == want1, f"W={W}: CFR_DROP1 model {drop1}, spec {want1}")
            require(drop2 - resid == want2, f"W={W}: stage 2 drops model {drop2 - resid}, "
                    f"spec {want2}")
    case.checks.append(check)
    return case.finish()


def overlap():
    """Stage 2 peaks of 1.5 T and 1.2 T seven samples apart, both allocated."""
    case = Case(2000, 7)
    load_cfr_pulse(case)
    thresholds = [16000, 16000, 16000, 12000]
    for k, T in enumerate(thresholds):
        cfr_setup(case, k, 0x02, thr2=T)
        case.bounds.append((k, T))
    start = case.now + 2
    case.tvalid[start:case.cycles - DP_LAT, :] = True

    # chain: (first scale, second scale, phase of the second against the first)
    pairs = [(1.5, 1.2, 0.0), (1.2, 1.5, 0.0), (1.5, 1.2, np.pi), (1.5, 1.2, np.pi / 2)]
    for k, (s1, s2, phase) in enumerate(pairs):
        T = thresholds[k]
        for index in range(5):
            sample = 3 * (start + 10 + 60 * index) + (index + 2 * k) % 6
            angle = 1.1 * index + 0.3 * k
            for offset, scale, turn in ((0, s1, 0.0), (7, s2, phase)):
                a = scale * T
                case.put(k, sample + offset, (round(a * np.cos(angle + turn)),
                                              round(a * np.sin(angle + turn))))

    case.skip_to(case.cycles - 30)
    case.read(IRQ_STATUS)
    for k in range(CHAINS):
        case.read(reg(k, CFR_DROP2))
        case.read(reg(k, CFR_RESID))

    def check(result):
        for k, T in enumerate(thresholds):
            require(spec_drops(case.stream(k), T, 1, 0, 10 ** 6) == 0,
                    f"chain {k}: a peak of the pairs would be dropped")
            end = case.cycles - 28 + 4 * k
            drop2 = apb_value(result, case, end, reg(k, CFR_DROP2))
            resid = apb_value(result, case, end + 2, reg(k, CFR_RESID))
            require(drop2 == resid, f"chain {k}: CFR_DROP2 {drop2} != CFR_RESID {resid}")
        resid0 = apb_value(result, case, case.cycles - 26, reg(0, CFR_RESID))
        require(resid0 > 0, "chain 0 pairs leave no residual sample")
    case.checks.append(check)
    return case.finish()


def busy_probe(case, chains, stage, pulse):
    """Pulse writes at the edges of the busy window of one generator on each of two chains.

    The first chain is written at its allocation cycle (accepted) and at the last
    busy cycle (refused), the second at its first busy cycle (refused) and the
    cycle after the window (accepted). Returns (chain, tap, value, accepted).
    """
    a, b = chains
    bit = 1 << stage
    lead = 0 if stage == 0 else 68
    enable = case.now + (case.now & 1) + 2 * lead
    peak_beat = enable - lead
    for chain, shift in ((a, 0), (b, 4)):
        value = (20000, -9000) if chain == a else (-15000, 14000)
        case.put(chain, 3 * (peak_beat + shift) + 1, value)
    case.write(reg(a, CFR_CTRL), bit, at=enable)
    case.write(reg(b, CFR_CTRL), bit, at=enable + 2)
    case.write(reg(a, CFR_CTRL), 0, at=enable + 4)
    case.write(reg(b, CFR_CTRL), 0, at=enable + 6)
    alloc = peak_beat + 37 + 68 * stage
    probes = []
    for chain, tap, at, accepted in ((a, 64, alloc, True), (b, 63, alloc + 5, False),
                                     (a, 70, alloc + 51, False), (b, 60, alloc + 56, True)):
        case.write(PULSE_ADDR, chain << 12 | tap, at=at - 2)
        value = (int(pulse[tap][0]) * 3 // 4, 1000)
        case.write(PULSE_DATA, word(value), err=not accepted, at=at)
        probes.append((chain, tap, value, accepted))
    return probes


def pulse_busy():
    """Pulse writes refused while CFR is enabled or a generator is busy."""
    case = Case(2300, 8)
    pulse = load_cfr_pulse(case)
    for k in range(CHAINS):
        case.write(reg(k, CFR_THR1), 8000)
        case.write(reg(k, CFR_THR2), 8000)
    case.tvalid[case.now:case.cycles - DP_LAT, :] = True

    case.write(PULSE_ADDR, 0 << 12 | 10)
    case.write(reg(0, CFR_CTRL), 0x1)
    case.write(PULSE_DATA, 0x11112222, err=True)
    case.write(reg(0, CFR_CTRL), 0x2)
    case.write(PULSE_DATA, 0x33334444, err=True)
    case.write(reg(0, CFR_CTRL), 0x0)
    case.write(PULSE_DATA, word(pulse[12]))
    case.write(PULSE_ADDR, 0 << 12 | 10)
    for tap in (10, 11, 12):
        case.read(PULSE_DATA, word(pulse[tap]))
    case.read(PULSE_ADDR, 13)
    case.skip_to(case.now + 60)

    probes = busy_probe(case, (0, 1), 0, pulse)
    case.skip_to(case.now + 30)
    probes += busy_probe(case, (2, 3), 1, pulse)
    case.skip_to(case.now + 30)
    for chain, tap, value, accepted in probes:
        case.write(PULSE_ADDR, chain << 12 | tap)
        case.read(PULSE_DATA, word(value if accepted else pulse[tap]))

    # The same peaks again show what the refused writes did not store
    again = case.now + 10
    for k in range(CHAINS):
        case.put(k, 3 * (again + 4 * k) + 2, (21000, 3000))
    case.write(reg(0, CFR_CTRL), 1, at=again - 2)
    case.write(reg(1, CFR_CTRL), 1)
    case.write(reg(2, CFR_CTRL), 3)
    case.write(reg(3, CFR_CTRL), 3)
    case.write(PULSE_ADDR, 3 << 12 | 5)
    case.write(PULSE_DATA, 0, err=True)

    case.skip_to(case.cycles - 30)
    for k in range(CHAINS):
        case.read(reg(k, CFR_DROP1))
        case.read(reg(k, CFR_DROP2))
    case.read(PULSE_ADDR, 3 << 12 | 6)
    return case.finish()


def table_traffic():
    """Shadow table writes in traffic, refused while a commit is pending."""
    case = Case(2400, 9)
    case.noise(range(CHAINS), 0, case.cycles, 7000)
    first_bank(case, [smooth_tables(case.rng) for _ in range(CHAINS)])
    for k in range(CHAINS):
        case.write(reg(k, ACT_CTRL), 0)
    for k in (0, 1):
        load_tables(case, k, smooth_tables(case.rng, main=14000))

    # Chain 0 refused at C0 + 2 and n0 + 3, chain 1 accepted at n1 + 4 with n1 = n0 + 3
    case.write(TBL_ADDR, 0 << 12 | 2)
    C0, n0 = commit(case, 0, 1, ahead=30)
    case.write(TBL_SLOPE, 0x7FFF7FFF, err=True)
    case.read(TBL_ADDR, 2)
    case.read(TBL_SLOPE, case.tbl_slope)
    case.write(reg(0, COMMIT), 2, err=True)
    C1, n1 = commit(case, 1, 1, ahead=n0 + 3 - case.now - 2)
    case.write(TBL_GAIN, word((2500, -700)), at=n0 + 1)
    case.tbl_gain = word((2500, -700))
    case.write(TBL_SLOPE, 0x7FFF7FFF, err=True, at=n0 + 3)
    case.write(TBL_ADDR, 1 << 12 | 1 << 6 | 3, at=n0 + 5)
    case.write(TBL_SLOPE, word((-40, 25)), at=n1 + 4)
    case.tbl_slope = word((-40, 25))
    case.read(TBL_ADDR, 1 << 12 | 1 << 6 | 4)
    status_read(case, 0, case.now, C0, n0, 1)
    status_read(case, 1, case.now, C1, n1, 1)

    # Second round the other way: chain 1 refused at n1 + 3, chain 0 accepted at n0 + 4
    case.skip_to(case.now + 20)
    C1, n1 = commit(case, 1, 2, ahead=25)
    C0, n0 = commit(case, 0, 0, ahead=n1 + 3 - case.now - 2)
    case.write(TBL_ADDR, 1 << 12 | 2, at=n1 + 1)
    case.write(TBL_SLOPE, word((11, 22)), err=True, at=n1 + 3)
    case.write(TBL_ADDR, 0 << 12 | 4 << 6 | 1, at=n1 + 5)
    case.write(TBL_SLOPE, word((-33, 44)), at=n0 + 4)
    case.tbl_slope = word((-33, 44))
    status_read(case, 0, case.now, C0, n0, 0)
    case.read(TBL_SLOPE, case.tbl_slope)

    # Load the rest of the new shadow banks in traffic and swap to them
    case.skip_to(case.now + 20)
    for k in (0, 1):
        load_tables(case, k, smooth_tables(case.rng, main=18000))
    for k in (0, 1):
        commit(case, k, k + 1, ahead=12)
    case.read(TBL_GAIN, case.tbl_gain)

    case.skip_to(case.cycles - 30)
    for k, value in enumerate((0b1100, 0b1100, 0b1001, 0b1001)):
        case.read(reg(k, ACT_STATUS), value)
    case.read(IRQ_STATUS, 0)
    return case.finish()


def reset_traffic():
    """Reset with pulses playing and a commit pending, then APB and AXI in the first cycle."""
    case = Case(2600, 10)
    pulse = load_cfr_pulse(case, (0, 1))
    load_tables(case, 2, smooth_tables(case.rng))
    point = commit(case, 2, 0, ahead=3)[1]
    case.skip_to(point + 5)
    case.write(reg(2, ACT_CTRL), 0)
    load_tables(case, 2, smooth_tables(case.rng))
    cfr_setup(case, 0, 0x03, 12000, 10000)
    cfr_setup(case, 1, 0x01, 9000)
    start = case.now + 2
    rst = start + 150
    case.noise(range(CHAINS), 0, case.cycles, 4000)
    for index, beat in enumerate(range(start + 10, rst + 3, 9)):
        for k in (0, 1):
            case.put(k, 3 * beat + (index + k) % 3, (17000 + 300 * index, -6000))
    case.put(0, 3 * (rst - 1) + 2, (25000, 4000))
    commit(case, 2, 1, ahead=500)
    case.read(reg(2, ACT_STATUS), 0b1111)

    # Reset of five cycles, with an access and a beat in the first cycle after it
    case.reset(rst, 5)
    first = rst + 5
    case.read_beat_count()
    case.write(PULSE_DATA, 0x00010002)
    case.read(reg(2, ACT_STATUS), 0)
    case.read(reg(2, ACT_CTRL), 1)
    case.read(reg(0, CFR_CTRL), 0)
    case.read(reg(1, CFR_DROP1), 0)
    case.read(IRQ_STATUS, 0)
    case.read(PULSE_ADDR, 1)
    case.write(reg(2, ACT_CTRL), 0, err=True)
    case.write(reg(2, COMMIT), 0)
    case.read(reg(2, ACT_STATUS), 0b0010)
    quiet = case.now + 10

    # CFR again on chain 0 from the kept pulse (tap 0 rewritten), tables again on chain 2
    case.write(PULSE_ADDR, 0)
    case.write(PULSE_DATA, word(pulse[0]))
    case.write(reg(0, CFR_THR1), 12000)
    case.write(reg(0, CFR_CTRL), 1)
    for index, beat in enumerate(range(case.now + 30, case.now + 400, 40)):
        case.put(0, 3 * beat + index % 3, (-16000, 15000 - 500 * index))
    load_tables(case, 2, smooth_tables(case.rng))
    point = commit(case, 2, 2, ahead=6)[1]
    case.skip_to(point + 5)
    case.write(reg(2, ACT_CTRL), 0)

    # A one-cycle reset near the end
    rst2 = case.cycles - 400
    case.reset(rst2, 1)
    case.read_beat_count()
    case.read_beat_count()
    case.skip_to(case.cycles - 30)
    for k in range(CHAINS):
        case.read(reg(k, ACT_STATUS), 0)
    case.read(reg(0, CFR_DROP1), 0)

    def check(result):
        for start, first_cycle, end in ((rst, first, quiet),
                                        (rst2, rst2 + 1, case.cycles - DP_LAT)):
            lost = result["dac_valid"][start:first_cycle + DP_LAT + 1]
            require(not lost.any(), "output valid for a beat from before the reset")
            beats = slice(first_cycle + 1, end)
            outs = slice(first_cycle + 1 + DP_LAT, end + DP_LAT)
            require(np.array_equal(result["dac_data"][outs], case.tdata[beats]),
                    "output after reset is not the input")
    case.checks.append(check)
    return case.finish()


def registers():
    """Reset values, RW bits, read-only and write strobes, unmapped addresses."""
    case = Case(900, 11)
    resets = [(ID, 0x5BD00001), (IRQ_STATUS, 0), (IRQ_ENABLE, 0), (TBL_ADDR, 0),
              (TBL_GAIN, 0), (TBL_SLOPE, 0), (PULSE_ADDR, 0)]
    chain_resets = [(CFR_CTRL, 0), (CFR_THR1, 0x7FFF), (CFR_THR2, 0x7FFF),
                    (CFR_GAIN1, 24167), (CFR_GAIN2, 24167), (CFR_DROP1, 0),
                    (CFR_DROP2, 0), (CFR_RESID, 0), (ACT_CTRL, 1),
                    (ACT_TAPS, 0x76543210), (ACT_STATUS, 0), (COMMIT_BEAT, 0)]
    case.read_beat_count()
    for addr, value in resets:
        case.read(addr, value)
    for k in range(CHAINS):
        for offset, value in chain_resets:
            case.read(reg(k, offset), value)
    case.read(PULSE_DATA, mask=0)
    case.read(PULSE_ADDR, 1)
    case.read(reg(3, COMMIT), 0)
    case.read(0x003, 0x5BD00001)
    case.read(reg(1, CFR_THR2) | 2, 0x7FFF)
    case.read(BEAT_COUNT | 1, case.now - 1)

    # Adaptation engine registers, idle
    engine_resets = [(0x040, 0), (0x048, 0), (0x04C, 512), (0x050, 0x04000003), (0x054, 16),
                     (0x058, 0x00100000), (0x05C, 20), (0x060, 8), (0x064, 0x8000), (0x068, 12),
                     (0x06C, 0x100), (0x070, 37888), (0x074, 64), (0x07C, 3264), (0x080, 0),
                     (0x084, 0), (0x088, 0), (0x08C, 0), (0x0C0, 0), (0x0C8, 0), (0x0D0, 0)]
    for addr, value in engine_resets:
        case.read(addr, value)
    for k in range(CHAINS):
        case.read(reg(k, 0x34), 24576)
    for addr, good, bad in [(0x068, 20, 21), (0x074, 256, 257), (reg(1, 0x34), 0x7FFF, 0x8000),
                            (0x040, 0x2, 0x3)]:
        case.write(addr, bad, err=True)
        case.write(addr, good)
        case.read(addr, good)
    case.write(0x040, 0)
    case.write(0x048, 1, err=True)

    # Read-write bits
    rw = [(IRQ_ENABLE, 0x1FFFFF), (TBL_ADDR, 0x31FF), (TBL_GAIN, MAX32),
          (PULSE_ADDR, 0x307F), (0x04C, 0xFFFF), (0x050, 0xFFFF000F), (0x054, 0xFFFF),
          (0x058, MAX32), (0x05C, 0xFF), (0x060, 0xFF), (0x064, 0xFFFF), (0x06C, MAX32),
          (0x070, 0xFFFF)]
    for k in range(CHAINS):
        rw += [(reg(k, off), 0xFFFF) for off in (CFR_THR1, CFR_THR2, CFR_GAIN1, CFR_GAIN2)]
        rw += [(reg(k, ACT_TAPS), MAX32), (reg(k, COMMIT_BEAT), MAX32)]
    for pattern in (MAX32, 0xA5A5A5A5, 0x5A5A5A5A):
        for addr, bits in rw:
            case.write(addr, pattern)
            case.read(addr, pattern & bits)
    case.tbl_gain = 0x5A5A5A5A
    for addr, value in resets[2:] + [(reg(k, o), v) for k in range(CHAINS)
                                     for o, v in chain_resets if o in (CFR_THR1, ACT_TAPS)]:
        case.write(addr, value)

    # Control registers with their own rules
    case.write(reg(0, CFR_CTRL), MAX32, err=True)
    case.write(reg(0, CFR_CTRL), 0xFFFFFFFC)
    case.read(reg(0, CFR_CTRL), 0x30)
    case.write(reg(0, CFR_CTRL), MAX32)
    case.read(reg(0, CFR_CTRL), 0x33)
    case.write(reg(0, CFR_CTRL), 0x00, err=True)
    case.write(reg(0, CFR_CTRL), 0x31)
    case.write(reg(0, CFR_THR1), 100, err=True)
    case.write(reg(0, CFR_THR2), 100)
    case.write(reg(0, CFR_CTRL), 0x30)
    case.write(reg(0, CFR_CTRL), 0x00)
    case.read(reg(0, CFR_CTRL), 0x00)
    case.write(reg(1, ACT_CTRL), MAX32)
    case.read(reg(1, ACT_CTRL), 0x71)
    case.read(reg(1, ACT_STATUS), 0)
    case.write(reg(1, ACT_CTRL), 0x01)
    case.write(TBL_ADDR, 0x31FF)
    case.write(TBL_SLOPE, 0x00010002)
    case.read(TBL_ADDR, 0x3000)
    case.read(TBL_SLOPE, 0x00010002)
    case.read(reg(3, ACT_STATUS), 0b1000)
    case.write(PULSE_ADDR, 0x307F)
    case.write(PULSE_DATA, 0x7FFF8001)
    case.read(PULSE_ADDR, 0x3000)
    case.write(PULSE_ADDR, 0x307F)
    case.read(PULSE_DATA, 0x7FFF8001)
    case.read(PULSE_ADDR, 0x3000)

    # Read-only registers and partial strobes change nothing
    case.write(ID, 0, err=True)
    case.write(BEAT_COUNT, 0, err=True)
    case.write(reg(2, ACT_STATUS), MAX32, err=True)
    case.read(ID, 0x5BD00001)
    case.read(reg(2, ACT_STATUS), 0)
    for strb in (0x0, 0x1, 0x7, 0xE):
        case.write(IRQ_ENABLE, 0xFFFF, strb=strb, err=True)
        case.write(reg(2, CFR_THR1), 0x1234, strb=strb, err=True)
    case.read(IRQ_ENABLE, 0)
    case.read(reg(2, CFR_THR1), 0x7FFF)
    case.write(TBL_ADDR, 0x2000)
    case.write(TBL_SLOPE, 0x5555, strb=0x3, err=True)
    case.read(TBL_ADDR, 0x2000)
    case.read(reg(2, ACT_STATUS), 0)
    case.write(reg(2, COMMIT), 0, strb=0xB, err=True)
    case.read(reg(2, ACT_STATUS), 0)
    case.write(reg(2, ACT_CTRL), 0x11, strb=0x1, err=True)
    case.read(reg(2, ACT_CTRL), 0x1)
    case.write(reg(2, COMMIT), 3, err=True)
    case.read(reg(2, ACT_STATUS), 0)

    # Unmapped addresses
    holes = [0x01C, 0x028, 0x02C, 0x030, 0x0CC, 0x0D8, 0x0FC, 0x138, 0x238, 0x3FC, 0x4F0, 0x500,
             0x504, 0x600, 0x1000, 0x8000, 0xFFFC]
    for addr in holes:
        case.read(addr, 0, err=True)
        case.write(addr, MAX32, err=True)

    # Late commits raise status bits from C + 3, W1C clears only the ones written
    C, _ = commit(case, 0, 1, beat=0)
    case.read(IRQ_STATUS, 0, at=C + 3)
    case.read(IRQ_STATUS, 0x1000)
    C, _ = commit(case, 2, 1, beat=0)
    case.read(IRQ_STATUS, 0x5000, at=C + 4)
    case.write(IRQ_STATUS, 0x0000)
    case.write(IRQ_STATUS, 0x1000, strb=0xE, err=True)
    case.read(IRQ_STATUS, 0x5000)
    case.write(IRQ_ENABLE, 0x4000)
    case.write(IRQ_STATUS, 0xFFFF1000)
    case.read(IRQ_STATUS, 0x4000)
    case.write(IRQ_ENABLE, 0x1000)
    case.write(IRQ_ENABLE, 0x4000)
    case.write(IRQ_STATUS, 0x4000)
    case.read(IRQ_STATUS, 0)
    case.read(reg(0, ACT_STATUS), 0b0001)
    case.read(reg(2, ACT_STATUS), 0b0001)
    case.read(reg(0, COMMIT_BEAT), 0)
    case.read_beat_count()

    def check(result):
        irq = result["irq"]
        require(irq.any() and not irq[:case.cmds[-1][1] - 60].any(),
                "irq does not follow the enabled late commit bit")
    case.checks.append(check)
    require(case.now < case.cycles, "register case too long")
    return case.finish()


def counters_irq():
    """Counter clears and status clears in the same cycle as steady events."""
    case = Case(1500, 12)
    # Chain 0: constant power above the bound, nothing qualifies, three residuals a beat
    case.write(reg(0, CFR_THR2), 1000)
    level = np.zeros((case.cycles, LANES, 2), np.int64)
    level[:, :, 0] = 8000
    case.tdata[:, 0] = level
    case.tvalid[2:900, 0] = True
    enable = case.write(reg(0, CFR_CTRL), 0x02, at=140)

    # Chain 1: flat gain 2 saturates every sample of a constant beat
    big = 20000
    entry = big * big >> 24
    for t in range(8):
        for e in (0, entry):
            case.write(TBL_ADDR, 1 << 12 | t << 6 | e)
            gain = word((32767, 0) if t == 0 else (0, 0))
            if gain != case.tbl_gain:
                case.write(TBL_GAIN, gain)
                case.tbl_gain = gain
            case.write(TBL_SLOPE, 0)
    point = commit(case, 1, 0, ahead=3)[1]
    case.skip_to(point + 5)
    case.write(reg(1, ACT_CTRL), 0)
    case.tdata[:, 1, :, 0] = big
    first = case.now + 10
    case.tvalid[first:1000, 1] = True
    case.read(IRQ_STATUS, 0, mask=0x000F, at=first + DP_LAT + 1)
    case.read(IRQ_STATUS, 0x0002, mask=0x000F, at=first + DP_LAT + 3)

    # Steady state on both chains: clear in the middle of the events
    case.skip_to(enable + 300)
    case.read(IRQ_STATUS, 0x0112)
    case.write(IRQ_ENABLE, 0x0112)
    case.write(IRQ_STATUS, 0x0112)
    case.read(IRQ_STATUS, 0x0112)
    clear = case.write(reg(0, CFR_RESID), 0)
    case.read(reg(0, CFR_RESID), 3, at=clear + 2)
    case.read(reg(0, CFR_RESID), 9)
    case.write(reg(0, CFR_DROP2), 12345)
    case.read(reg(0, CFR_DROP2), 3)
    case.read(reg(0, CFR_DROP1), 0)
    case.write(IRQ_STATUS, 0x0002)
    case.write(IRQ_STATUS, 0x0002)
    case.read(IRQ_STATUS, 0x0112)
    case.write(reg(0, CFR_RESID), 0, strb=0x7, err=True)
    case.read(reg(0, CFR_RESID), 3 * (case.now - 1 - clear))

    # After the traffic: clears take effect, counters read zero
    case.skip_to(1000 + DP_LAT + 20)
    case.write(IRQ_STATUS, 0xFFFF)
    case.read(IRQ_STATUS, 0)
    for offset in (CFR_DROP1, CFR_DROP2, CFR_RESID):
        case.write(reg(0, offset), 0)
        case.read(reg(0, offset), 0)
    case.read(reg(1, CFR_DROP2), 0)

    def check(result):
        irq = result["irq"]
        on = case.cmds[[c[2] for c in case.cmds].index(IRQ_ENABLE)][1] + 1
        off = 1000 + DP_LAT + 20
        require(irq[on:off - 100].all(), "irq drops while the events are steady")
    case.checks.append(check)
    return case.finish()


def act_edges():
    """Index saturation at shifts 0 and 7, and tap sums clamped on one data tap."""
    case = Case(1300, 13)
    rng = case.rng
    # chain: (shift, taps, entries used, gain of every table, slope of every table)
    config = [
        (0, 0x76543210, (0, 63), (19000, -3000), (300, -200)),
        (7, 0x76543210, (0, 63), (15000, 6000), (-250, 400)),
        (0, 0x00000000, (0,), (30000, -20000), (90, -60)),
        (0, 0xFFF33333, (0,), (-30000, 26000), (-70, 30)),
    ]
    gains, slopes = [], []
    for k, (shift, taps, entries, gain, slope) in enumerate(config):
        if shift:
            case.write(reg(k, ACT_CTRL), shift << 4 | 1)
        if taps != 0x76543210:
            case.write(reg(k, ACT_TAPS), taps)
        g = np.zeros((8, 64, 2), np.int64)
        d = np.zeros((8, 64, 2), np.int64)
        for t in range(8):
            scale = 1.0 if t == 0 or taps != 0x76543210 else 0.1 * (t % 4 - 1.5)
            for e in entries:
                g[t, e] = (round(gain[0] * scale) + 37 * e, round(gain[1] * scale) - 11 * e)
                d[t, e] = (round(slope[0] * scale), round(slope[1] * scale))
                case.write(TBL_ADDR, k << 12 | t << 6 | e)
                if word(g[t, e]) != case.tbl_gain:
                    case.write(TBL_GAIN, word(g[t, e]))
                    case.tbl_gain = word(g[t, e])
                case.write(TBL_SLOPE, word(d[t, e]))
        gains.append(g)
        slopes.append(d)
    points = [commit(case, k, 0, ahead=3)[1] for k in range(CHAINS)]
    case.skip_to(max(points) + 5)
    cleared = [case.write(reg(k, ACT_CTRL), config[k][0] << 4) for k in range(CHAINS)]
    start = case.now + 2 - NAME_OFS
    stop = case.cycles - DP_LAT - 20

    # Small samples read entry 0, large ones entry 63 near and beyond the index limit
    n = (stop - start) * LANES
    edges = [[(32767, 0), (32767, 300), (-32768, -32768), (23170, 23170), (-32512, 0),
              (0, 32767), (-23170, 23171)],
             [(2896, 43), (2896, 42), (2874, 0), (-2880, 0), (2048, 2048), (0, -4000),
              (3000, 3000)]]
    for k in range(CHAINS):
        small = {0: 250, 1: 300, 2: 2000, 3: 1800}[k]
        r = small * np.sqrt(rng.random(n))
        a = 2 * np.pi * rng.random(n)
        x = np.stack([np.round(r * np.cos(a)), np.round(r * np.sin(a))], axis=1)
        if k < 2:
            big = rng.random(n) < 0.35
            x[big] = np.array(edges[k])[rng.integers(0, len(edges[k]), big.sum())]
        case.tdata[start:stop, k] = x.reshape(-1, LANES, 2)
        case.tvalid[start:stop, k] = True
        case.gap(k, start + 100 + 7 * k, start + 104 + 7 * k)

    saturated = []

    def check(result):
        for k, (shift, taps, _, _, _) in enumerate(config):
            first = 3 * (cleared[k] + 1 - NAME_OFS)
            x = case.stream(k)
            z, sat = spec_actuator(x, taps, shift, gains[k], slopes[k])
            accepted = np.repeat(case.tvalid[:, k], LANES)
            z = np.where(accepted[:, None], z, 0)
            out = result["dac_data"][DP_LAT:, k].reshape(-1, 2)
            lo, hi = max(first, 3 * start), 3 * (case.cycles - DP_LAT)
            require(np.array_equal(out[lo:hi], z[lo:hi]),
                    f"chain {k} model output differs from the actuator reference")
            saturated.append(bool((sat & accepted)[lo:hi].any()))
        require(saturated == [True, False, False, False],
                f"saturation on chains {saturated}")
    case.checks.append(check)

    case.skip_to(case.cycles - 20)
    case.read(IRQ_STATUS, 0x0001, mask=0x000F)
    return case.finish()


def enable_edges():
    """Stage enables and the residual check at the exact block and beat boundaries."""
    case = Case(1700, 14)
    pulse = load_cfr_pulse(case)
    T = 10000
    for k in range(CHAINS):
        case.write(reg(k, CFR_THR1), T)
        case.write(reg(k, CFR_THR2), T)
    case.tvalid[:case.cycles - DP_LAT, :] = True
    peaks = []

    def peak(chain, beat, lane, scale=1.5, landed=None):
        angle = 0.9 * len(peaks)
        value = (round(scale * T * np.cos(angle)), round(scale * T * np.sin(angle)))
        case.put(chain, 3 * beat + lane, value)
        peaks.append((chain, 3 * beat + lane, value, landed))

    # Stage 1: enable at E (even) and disable at D (odd)
    E = case.now + (case.now & 1) + 2
    D = E + 61
    case.write(reg(0, CFR_CTRL), 1, at=E)
    case.write(reg(1, CFR_CTRL), 1, at=E + 2)
    case.write(reg(0, CFR_CTRL), 0, at=D)
    case.write(reg(1, CFR_CTRL), 0, at=D + 2)
    peak(0, E - 1, 2, landed=False)
    peak(1, E + 2, 0, landed=True)
    peak(0, D, 2, landed=True)
    peak(1, D + 3, 0, landed=False)

    # Stage 2: enable at F (even) and disable at G (odd), blocks 68 beats back
    F = D + 7
    G = F + 121
    case.write(reg(2, CFR_CTRL), 2, at=F)
    case.write(reg(3, CFR_CTRL), 2, at=F + 2)
    case.read(reg(2, CFR_RESID), 0, at=F + 13)
    case.read(reg(3, CFR_RESID), 1, at=F + 16)
    case.read(reg(2, CFR_RESID), 1, at=F + 18)
    case.write(reg(2, CFR_CTRL), 0, at=G)
    case.write(reg(3, CFR_CTRL), 0, at=G + 2)
    peak(2, F - 69, 2, landed=False)
    peak(3, F - 66, 0, landed=True)
    peak(2, G - 68, 2, landed=True)
    peak(3, G - 65, 0, landed=False)

    # Residual check 136 beats back, each visible from 149 cycles after its beat, and
    # on chain 3 also at the disable, behind a plateau
    # whose first sample is cancelled and whose other two stay above the bound
    peak(2, F - 137, 2)
    peak(2, F - 136, 0)
    peak(3, F - 135, 2)
    peak(3, F - 134, 0)
    for lane in (1, 2, 3):
        case.put(3, 3 * (G + 2 - 137) + lane, (24000, 18000))

    case.skip_to(case.cycles - 30)
    for k in range(CHAINS):
        case.read(reg(k, CFR_DROP2))
        case.read(reg(k, CFR_RESID), 2 if k == 2 else None)

    def check(result):
        for chain, sample, value, landed in peaks:
            if landed is None:
                continue
            beat, lane = divmod(sample, LANES)
            out = tuple(int(v) for v in result["dac_data"][beat + DP_LAT, chain, lane])
            want = spec_isolated(value, T, GAIN_UNITY, pulse[64]) if landed else value
            require(out == want, f"chain {chain} peak at beat {beat} lane {lane}: "
                    f"model {out}, spec {want}")
    case.checks.append(check)
    return case.finish()


CASES = [
    ("dir_bank_swap", bank_swap),
    ("dir_bypass_switch", bypass_switch),
    ("dir_tdd_cfr", tdd_cfr),
    ("dir_isolated_peak", isolated_peak),
    ("dir_drops", drops),
    ("dir_windows", windows),
    ("dir_overlap", overlap),
    ("dir_pulse_busy", pulse_busy),
    ("dir_table_traffic", table_traffic),
    ("dir_reset_traffic", reset_traffic),
    ("dir_registers", registers),
    ("dir_counters_irq", counters_irq),
    ("dir_act_edges", act_edges),
    ("dir_enable_edges", enable_edges),
]
