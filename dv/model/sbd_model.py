"""Reference model of Seablite-DPD, bit-exact and cycle-accurate at the ports."""

import bisect

import numpy as np

CHAINS = 4
LANES = 3
MAX32 = 0xFFFFFFFF

IN_LAT = 1
STAGE_LAT = 68
ACT_NAME_OFS = 137
DP_LAT = 148
GENS = 6
TAPS = 128
PEAK_TAP = 64
GEN_BLOCKS = 26
ALLOC_LAT = 36
BUSY_CYCLES = 51
KQ = 107922
GAIN_UNITY = 24167
BLOCK_ID = 0x5BD00001

# Cycle of every counter and status event, relative to its beat c, to the
# first beat 2j of its block, or to the cycle C of the COMMIT write. The
# count and status bit are visible one cycle later.
EV_DROP1 = IN_LAT + ALLOC_LAT                  # 2j + 37
EV_DROP2 = IN_LAT + STAGE_LAT + ALLOC_LAT      # 2j + 105
EV_RESID = DP_LAT                              # c + 148
EV_SAT = DP_LAT                                # c + 148
EV_LATE = 2                                    # C + 2

# Residual samples count in CFR_DROP2, so we let them set CFR_DROP as well
RESID_SETS_DROP_IRQ = True

# Global register offsets
REG_ID = 0x000
REG_BEAT_COUNT = 0x004
REG_IRQ_STATUS = 0x008
REG_IRQ_ENABLE = 0x00C
REG_TBL_ADDR = 0x010
REG_TBL_GAIN = 0x014
REG_TBL_SLOPE = 0x018
REG_PULSE_ADDR = 0x020
REG_PULSE_DATA = 0x024

# Chain register offsets
CHAIN_BASE = 0x100
CHAIN_STRIDE = 0x100
REG_CFR_CTRL = 0x00
REG_CFR_THR1 = 0x04
REG_CFR_THR2 = 0x08
REG_CFR_GAIN1 = 0x0C
REG_CFR_GAIN2 = 0x10
REG_CFR_DROP1 = 0x14
REG_CFR_DROP2 = 0x18
REG_CFR_RESID = 0x1C
REG_ACT_CTRL = 0x20
REG_ACT_TAPS = 0x24
REG_ACT_STATUS = 0x28
REG_COMMIT_BEAT = 0x2C
REG_COMMIT = 0x30

REG_GAIN_LIMIT = 0x34
RST_GAIN_LIMIT = 24576
IRQ_MASK = 0x1FFFFF

# Adaptation engine registers: reset value, writable bits (None for read-only
# or write-only command), largest value accepted. The model keeps the engine
# idle, so only their reset values and access rules are modelled.
ENGINE_REGS = {
    0x040: (0, 0xFF33, 0xFF32),
    0x044: (0, None, None),
    0x048: (0, None, None),
    0x04C: (512, 0xFFFF, 0xFFFF),
    0x050: (0x04000003, 0xFFFF000F, MAX32),
    0x054: (16, 0xFFFF, 0xFFFF),
    0x058: (0x00100000, MAX32, MAX32),
    0x05C: (20, 0xFF, 0xFF),
    0x060: (8, 0xFF, 0xFF),
    0x078: (8, 0xFF, 0xFF),
    0x064: (0x8000, 0xFFFF, 0xFFFF),
    0x068: (12, 0x1F, 20),
    0x06C: (0x100, MAX32, MAX32),
    0x070: (37888, 0xFFFF, 0xFFFF),
    0x074: (64, 0x1FF, 256),
    0x07C: (3264, 0xFFFF, 0xFFFF),
    0x080: (0, 0, None),
    0x084: (0, 0, None),
    0x088: (0, 0, None),
    0x08C: (0, 0, None),
    0x0C8: (0, 0, None),
}
ENGINE_RO = list(range(0x090, 0x0C8, 4))
REG_SEQ_CMD = 0x044
REG_MEM_ADDR = 0x0D0
REG_MEM_DATA = 0x0D4
SEQ_START = 0x1
SEQ_INIT = 0x4
SEQ_STOP = 0x2

# Engine memories behind MEM_DATA, in words
MEM_WORDS = {0: 8193, 1: 8193, 2: 1956, 3: 48, 4: 48, 5: 48, 6: 96}
MEM_COEF = 3
# Power-on reset of the benches, in cycles
INIT_RESET = 3

# Memories whose reads are refused while the engine is busy, and around a reset
MEM_IDLE_READ = (0, 1, 2, 5, 6)

IRQ_ACT_SAT = 0
IRQ_CFR_DROP = 4
IRQ_CFR_RESID = 8
IRQ_LATE_COMMIT = 12

RST_THR = 0x7FFF
RST_ACT_CTRL = 0x1
RST_ACT_TAPS = 0x76543210


def chain_addr(k, off):
    return CHAIN_BASE + CHAIN_STRIDE * k + off


class ModelError(Exception):
    """The stimulus reaches behaviour the specification leaves open."""


# Arithmetic helpers

def sat16(v):
    return np.clip(v, -32768, 32767)


def cordic_alpha(I, Q, T, g):
    """Cancellation amplitude (alpha.I, alpha.Q) of picked samples (I, Q)."""
    I, Q, T, g = np.broadcast_arrays(*(np.asarray(a, dtype=np.int64)
                                       for a in (I, Q, T, g)))
    X = I << 2
    Y = Q << 2
    flip = X < 0
    X = np.where(flip, -X, X)
    Y = np.where(flip, -Y, Y)

    dirs = []
    for i in range(16):
        up = Y >= 0
        X, Y = (np.where(up, X + (Y >> i), X - (Y >> i)),
                np.where(up, Y - (X >> i), Y + (X >> i)))
        dirs.append(up)

    KT = (T * KQ + (1 << 13)) >> 14
    X = np.maximum(X - KT, 0)
    Y = np.zeros_like(X)
    for i in range(16):
        up = dirs[i]
        X, Y = (np.where(up, X - (Y >> i), X + (Y >> i)),
                np.where(up, Y + (X >> i), Y - (X >> i)))

    X = np.where(flip, -X, X)
    Y = np.where(flip, -Y, Y)
    return (X * g + (1 << 17)) >> 18, (Y * g + (1 << 17)) >> 18


def power(x):
    x = np.asarray(x, dtype=np.int64)
    return x[..., 0] * x[..., 0] + x[..., 1] * x[..., 1]


def qualify(p, T, W):
    """Qualified flags of power samples p with per-sample threshold T and window W."""
    p = np.asarray(p, dtype=np.int64)
    n = len(p)
    T = np.broadcast_to(np.asarray(T, dtype=np.int64), (n,))
    W = np.broadcast_to(np.asarray(W, dtype=np.int64), (n,))
    pad = np.concatenate([np.zeros(4, np.int64), p, np.zeros(4, np.int64)])
    q = p > T * T
    for k in range(1, 5):
        before = pad[4 - k:4 - k + n]
        after = pad[4 + k:4 + k + n]
        q &= (W < k) | ((p > before) & (p >= after))
    return q


def cfr_stage(x, enable, thr, gain, window, pulse):
    """One CFR stage over a segment.

    x: (S, 2) stage input, S a multiple of 6 and sample 0 the first after
    reset. enable, thr, gain, window: per block. pulse: the (128, 2) pulse,
    or a function of the block number returning (key, pulse) for the pulse
    RAM contents a generator allocated in that block plays. A pulse of None
    stands for unwritten taps.
    Returns y (S, 2), drops per block, and the allocations as a list of
    (block, generator, offset, alpha_i, alpha_q).
    """
    x = np.asarray(x, dtype=np.int64)
    nblk = len(x) // 6
    p = power(x)
    q = qualify(p, np.repeat(thr, 6), np.repeat(window, 6))
    q &= np.repeat(np.asarray(enable, bool), 6)

    qb = q.reshape(nblk, 6)
    nq = qb.sum(axis=1)
    pick = np.argmax(np.where(qb, p.reshape(nblk, 6), -1), axis=1)

    free_from = [0] * GENS
    drops = np.zeros(nblk, np.int64)
    allocs = []
    for j in np.nonzero(nq)[0]:
        gen = next((k for k in range(GENS) if free_from[k] <= j), None)
        if gen is None:
            drops[j] = nq[j]
            continue
        free_from[gen] = j + GEN_BLOCKS
        drops[j] = nq[j] - 1
        allocs.append((int(j), gen, int(pick[j])))

    S = np.zeros((len(x), 2), np.int64)
    result = []
    if allocs:
        blocks = np.array([a[0] for a in allocs])
        pos = 6 * blocks + np.array([a[2] for a in allocs])
        aI, aQ = cordic_alpha(x[pos, 0], x[pos, 1], np.asarray(thr)[blocks],
                              np.asarray(gain)[blocks])
        if callable(pulse):
            picked = [pulse(j) for j in blocks]
        else:
            picked = [(0, pulse)] * len(blocks)
        keys = np.array([kp[0] for kp in picked])
        cut = slice(PEAK_TAP, PEAK_TAP + len(x))
        for key in np.unique(keys):
            sel = keys == key
            h = picked[int(np.argmax(sel))][1]
            if h is None:
                raise ModelError("a CFR generator plays a pulse with unwritten taps")
            h = np.asarray(h, np.int64)
            impI = np.zeros(len(x), np.int64)
            impQ = np.zeros(len(x), np.int64)
            impI[pos[sel]] = aI[sel]
            impQ[pos[sel]] = aQ[sel]
            S[:, 0] += (np.convolve(impI, h[:, 0]) - np.convolve(impQ, h[:, 1]))[cut]
            S[:, 1] += (np.convolve(impI, h[:, 1]) + np.convolve(impQ, h[:, 0]))[cut]
        result = [a + (int(i), int(qq)) for a, i, qq in zip(allocs, aI, aQ)]

    y = sat16((x * 32768 - S + (1 << 14)) >> 15)
    return y, drops, result


CORDIC_GAIN = float(np.prod(np.sqrt(1 + 0.25 ** np.arange(16))))


def cfr_stage_ideal(x, thr, gain, window, pulse, per_block=False, gens=None, in_flight=False,
                    peak_tap=PEAK_TAP):
    """Float counterpart of cfr_stage with settings fixed over the record.

    x is complex or (S, 2). Every qualified sample gets a pulse unless
    per_block picks one per block, gens limits the generators as in the
    block, and in_flight takes the excess of the peak after the pulses
    already placed. The excess is exact. The pulse is (N, 2) in units of
    2^-15, any length, with its peak at peak_tap.
    Returns y (complex) and the number of pulses.
    """
    x = np.asarray(x)
    if not np.iscomplexobj(x):
        x = x[..., 0].astype(float) + 1j * x[..., 1]
    pulse = np.asarray(pulse, float)
    h = (pulse[:, 0] + 1j * pulse[:, 1]) / 32768.0
    scale = gain * CORDIC_GAIN ** 2 / 65536.0

    # Qualification
    p = np.abs(x) ** 2
    pad = np.concatenate([np.zeros(4), p, np.zeros(4)])
    n = len(p)
    q = p > float(thr) ** 2
    for k in range(1, window + 1):
        q &= (p > pad[4 - k:4 - k + n]) & (p >= pad[4 + k:4 + k + n])

    # Picks
    if per_block:
        blocks = n // 6
        qb = q[:6 * blocks].reshape(blocks, 6)
        pick = np.argmax(np.where(qb, p[:6 * blocks].reshape(blocks, 6), -1), axis=1)
        picked = [6 * j + int(pick[j]) for j in np.nonzero(qb.any(axis=1))[0]]
    else:
        picked = [int(i) for i in np.nonzero(q)[0]]
    if gens is not None:
        free_from = [0] * gens
        kept = []
        for position in picked:
            block = position // 6
            gen = next((k for k in range(gens) if free_from[k] <= block), None)
            if gen is not None:
                free_from[gen] = block + GEN_BLOCKS
                kept.append(position)
        picked = kept

    # Pulses, with S[m] the sum at sample m - peak_tap
    S = np.zeros(n + len(h), complex)
    for position in picked:
        peak = x[position] - S[position + peak_tap] if in_flight else x[position]
        excess = max(abs(peak) - thr, 0.0)
        if excess > 0:
            S[position:position + len(h)] += scale * excess * peak / abs(peak) * h
    return x - S[peak_tap:peak_tap + n], len(picked)


def act_index(p, s):
    """Table entry i and fraction f for power p and index shift s."""
    v = np.asarray(p, np.int64) << np.asarray(s, np.int64)
    big = v >= (1 << 30)
    i = np.where(big, 63, v >> 24)
    f = np.where(big, 1023, (v >> 14) & 1023)
    return i, f


def actuator(x, shift, taps, bank_id, banks, need):
    """Actuator output of every sample of x.

    x: (S, 2) actuator input. shift: per sample, the shift seen when that
    sample was at the actuator input. taps: per sample, ACT_TAPS in force for
    that output sample. bank_id: per sample, index into banks, a list of
    (gain, slope, known) with gain and slope (8, 64, 2) and known (8, 64).
    need: per sample, whether the output is used (an error is raised if such
    a sample reads an unwritten entry).
    Returns z (S, 2) and the per-sample saturation flag.
    """
    x = np.asarray(x, np.int64)
    n = len(x)
    xp = np.concatenate([np.zeros((3, 2), np.int64), x])
    i_all, f_all = act_index(power(x), shift)
    i_all = np.concatenate([np.zeros(3, np.int64), i_all])
    f_all = np.concatenate([np.zeros(3, np.int64), f_all])
    G = np.stack([b[0] for b in banks])
    D = np.stack([b[1] for b in banks])
    K = np.stack([b[2] for b in banks])
    taps = np.asarray(taps, np.int64)
    bank_id = np.asarray(bank_id, np.int64)
    idx = np.arange(n) + 3

    A = np.zeros((4, n, 2), np.int64)
    for t in range(8):
        field = (taps >> (4 * t)) & 0xF
        m_t = field & 3
        l_t = field >> 2
        src = idx - l_t
        i = i_all[src]
        f = f_all[src]
        bad = need & ~K[bank_id, t, i]
        if bad.any():
            k = int(np.argmax(bad))
            raise ModelError(f"actuator sample {k} reads unwritten entry "
                             f"{int(i[k])} of table {t}")
        g = (G[bank_id, t, i] * 1024 + f[:, None] * D[bank_id, t, i] + 512) >> 10
        for m in range(4):
            A[m] += np.where((m_t == m)[:, None], g, 0)
    A = np.clip(A, -(1 << 17), (1 << 17) - 1)

    acc = np.zeros((n, 2), np.int64)
    for m in range(4):
        xm = xp[idx - m]
        acc[:, 0] += A[m, :, 0] * xm[:, 0] - A[m, :, 1] * xm[:, 1]
        acc[:, 1] += A[m, :, 0] * xm[:, 1] + A[m, :, 1] * xm[:, 0]
    raw = (acc + (1 << 13)) >> 14
    z = sat16(raw)
    return z, (raw != z).any(axis=1)


# Register timelines

def timeline(changes, reset, length):
    """Value seen in each cycle 0..length-1 from (first cycle, value) changes."""
    out = np.full(length, reset, dtype=np.int64)
    for cycle, value in changes:
        if cycle < length:
            out[cycle:] = value
    return out


def _count_since(cum, clears, k):
    """Sum of events in cycles [last clear <= k-1, k-1], clears sorted."""
    pos = bisect.bisect_right(clears, k - 1) - 1
    start = clears[pos] if pos >= 0 else 0
    return int(cum[k] - cum[start])


def _count_since_vec(cum, clears, ks):
    clears = np.asarray(clears, np.int64)
    if len(clears) == 0:
        return cum[ks] - cum[0]
    pos = np.searchsorted(clears, ks - 1, side="right") - 1
    start = np.where(pos >= 0, clears[np.maximum(pos, 0)], 0)
    return cum[ks] - cum[start]


class _Rams:
    """Table and pulse RAM contents, which survive reset."""

    def __init__(self):
        self.gain = np.zeros((CHAINS, 2, 8, 64, 2), np.int64)
        self.slope = np.zeros((CHAINS, 2, 8, 64, 2), np.int64)
        self.known = np.zeros((CHAINS, 2, 8, 64), bool)
        self.pulse = np.zeros((CHAINS, TAPS, 2), np.int64)
        self.pulse_known = np.zeros((CHAINS, TAPS), bool)

    def copy(self):
        r = _Rams.__new__(_Rams)
        for k, v in self.__dict__.items():
            setattr(r, k, v.copy())
        return r

    def bank(self, k, b):
        return (self.gain[k, b].copy(), self.slope[k, b].copy(),
                self.known[k, b].copy())


def _s16(v):
    v &= 0xFFFF
    return v - 0x10000 if v & 0x8000 else v


def _sext18(v):
    v &= 0x3FFFF
    return v - 0x40000 if v & 0x20000 else v


def _u16(v):
    return int(v) & 0xFFFF


class _Segment:
    """Everything between two resets.

    We first walk the APB commands in cycle order, which decides the responses
    and builds the register timelines, then run the datapath over the whole
    segment, and last resolve the counters, status and reads that depend on
    datapath events. A PULSE_DATA write is refused while a generator is busy,
    and that depends on the datapath, so walk and datapath are repeated until
    those decisions agree with the busy flags.
    """

    def __init__(self, start, length, cmds, accepted, xin, rams, lone_reset=False,
                 mem_addr_before=None):
        self.start = start
        self.L = length
        self.cmds = cmds            # list of (index in run cmds, cmd)
        self.accepted = accepted    # (L, 4) bool
        self.xin = xin              # (L, 4, 3, 2) int64, zero where not accepted
        self.rams0 = rams
        self.pulse_ok = {}          # PULSE_DATA write decisions by command index
        # The reset before the segment lasted one cycle, and MEM_ADDR in that cycle
        # (None when unknown, after power-on)
        self.lone_reset = lone_reset
        self.mem_addr_before = mem_addr_before

    # Walk the APB commands

    def walk(self):
        L = self.L
        rams = self.rams0.copy()
        resp = {}
        deferred = []
        ch = [dict(ctrl=[], thr1=[], thr2=[], gain1=[], gain2=[], act=[], taps=[],
                   commits=[], pulse_writes=[], clr_drop1=[], clr_drop2=[],
                   clr_resid=[], pulse_checks=[],
                   banks=[(-(1 << 62), rams.bank(k, 0))])
              for k in range(CHAINS)]
        irq_en = []
        irq_clr = []
        reg = dict(irq_en=0, tbl_addr=0, tbl_gain=0, tbl_slope=0, pulse_addr=0, mem_addr=0)
        coef = {}
        engine = {addr: value[0] for addr, value in ENGINE_REGS.items()}
        creg = [dict(ctrl=0, thr1=RST_THR, thr2=RST_THR, gain1=GAIN_UNITY,
                     gain2=GAIN_UNITY, act=RST_ACT_CTRL, taps=RST_ACT_TAPS,
                     commit_beat=0, gain_limit=RST_GAIN_LIMIT, loaded=[False, False])
                for _ in range(CHAINS)]

        def pending(k, cyc):
            return any(c0 + 1 <= cyc <= n + 3 for c0, n, _, _ in ch[k]["commits"])

        def swap_due(k, cyc):
            return any(c0 + 1 <= cyc <= n for c0, n, _, _ in ch[k]["commits"])

        def active(k, cyc):
            return sum(1 for _, n, _, _ in ch[k]["commits"] if n + 1 <= cyc) & 1

        for index, cmd in self.cmds:
            kind, C, addr = cmd[0], cmd[1] - self.start, cmd[2] & 0xFFFC
            if C < 0 or C >= L:
                raise ModelError(f"command {cmd} is not inside a segment")
            # A setup phase in the last reset cycle reads the state after reset
            setup = max(C - 1, 0)
            write = kind == "W"
            data = int(cmd[3]) & MAX32 if write else 0
            strb = (cmd[4] if len(cmd) > 4 else 0xF) if write else 0xF
            ok, rdata = True, 0

            chain, off = None, addr
            if addr >= CHAIN_BASE:
                chain, off = (addr - CHAIN_BASE) // CHAIN_STRIDE, addr % CHAIN_STRIDE
                if chain >= CHAINS:
                    chain, off = None, -1

            if chain is None:
                if off == REG_ID:
                    ok, rdata = not write, BLOCK_ID
                elif off == REG_BEAT_COUNT:
                    ok, rdata = not write, setup
                elif off == REG_IRQ_STATUS:
                    if not write:
                        deferred.append((index, "status", None, setup))
                    elif strb == 0xF:
                        irq_clr.append((C, data & IRQ_MASK))
                elif off == REG_IRQ_ENABLE:
                    rdata = reg["irq_en"]
                    if write and strb == 0xF:
                        reg["irq_en"] = data & IRQ_MASK
                        irq_en.append((C + 1, reg["irq_en"]))
                elif off == REG_TBL_ADDR:
                    rdata = reg["tbl_addr"]
                    if write and strb == 0xF:
                        reg["tbl_addr"] = data & 0x31FF
                elif off == REG_TBL_GAIN:
                    rdata = reg["tbl_gain"]
                    if write and strb == 0xF:
                        reg["tbl_gain"] = data
                elif off == REG_TBL_SLOPE:
                    rdata = reg["tbl_slope"]
                    if write and strb == 0xF:
                        a = reg["tbl_addr"]
                        k = (a >> 12) & 3
                        if pending(k, C):
                            ok = False
                        else:
                            reg["tbl_slope"] = data
                            b = 1 - active(k, C)
                            t, e = (a >> 6) & 7, a & 63
                            gw = reg["tbl_gain"]
                            rams.gain[k, b, t, e] = (_s16(gw), _s16(gw >> 16))
                            rams.slope[k, b, t, e] = (_s16(data), _s16(data >> 16))
                            rams.known[k, b, t, e] = True
                            creg[k]["loaded"][b] = True
                            reg["tbl_addr"] = (a & 0x3000) | ((a + 1) & 0x1FF)
                elif off == REG_PULSE_ADDR:
                    rdata = reg["pulse_addr"]
                    if write and strb == 0xF:
                        reg["pulse_addr"] = data & 0x307F
                elif off == REG_PULSE_DATA:
                    a = reg["pulse_addr"]
                    k, tap = (a >> 12) & 3, a & 127
                    if write:
                        if strb == 0xF and creg[k]["ctrl"] & 3 == 0:
                            ch[k]["pulse_checks"].append((index, C))
                            if self.pulse_ok.get(index, True):
                                rams.pulse[k, tap] = (_s16(data), _s16(data >> 16))
                                rams.pulse_known[k, tap] = True
                                ch[k]["pulse_writes"].append((C, tap, rams.pulse[k, tap].copy()))
                            else:
                                ok = False
                        else:
                            ok = False
                    else:
                        if rams.pulse_known[k, tap]:
                            rdata = (_u16(rams.pulse[k, tap, 0])
                                     | (_u16(rams.pulse[k, tap, 1]) << 16))
                        else:
                            rdata = None
                    # A partial write changes nothing, not even the tap
                    if not write or strb == 0xF:
                        reg["pulse_addr"] = (a & 0x3000) | ((a + 1) & 0x7F)
                elif off in ENGINE_REGS:
                    reset_value, bits, largest = ENGINE_REGS[off]
                    rdata = 0 if off == REG_SEQ_CMD else engine[off]
                    if write and off == REG_SEQ_CMD:
                        # A stop while the engine is idle is accepted and does nothing
                        if bin(data & (SEQ_START | SEQ_STOP | SEQ_INIT)).count("1") > 1:
                            ok = False
                        elif data & (SEQ_START | SEQ_INIT) and strb == 0xF:
                            raise ModelError("the model keeps the adaptation engine idle")
                    elif write and bits is None:
                        ok = False
                    elif write and bits == 0:
                        engine[off] = 0
                    elif write and strb == 0xF:
                        if (data & bits) > largest or ((data >> 0) & 3) == 3 and off == 0x040:
                            ok = False
                        else:
                            engine[off] = data & bits
                elif off in ENGINE_RO:
                    ok = not write
                elif off == REG_MEM_ADDR:
                    rdata = reg["mem_addr"]
                    if write and strb == 0xF:
                        reg["mem_addr"] = data & 0x3FFFFF
                elif off == REG_MEM_DATA:
                    # Only the current coefficients are held, and only what this segment wrote
                    a = reg["mem_addr"]
                    lone = not write and C == 0 and self.lone_reset
                    if lone:
                        # Decoded in a one-cycle reset, so with MEM_ADDR from before it.
                        # After power-on that is unknown, but only memories 3 and 4 (96 of
                        # its 2^22 values) could answer, so we take the read as refused.
                        a = self.mem_addr_before
                        if a is None:
                            a = MEM_IDLE_READ[0] << 16
                    k, memory, word = (a >> 20) & 3, (a >> 16) & 15, a & 0xFFFF
                    ok = word < MEM_WORDS.get(memory, 0)
                    if write:
                        ok = ok and memory == MEM_COEF and strb == 0xF
                        if ok:
                            coef[k, word] = _sext18(data) & MAX32
                    elif ok and memory in MEM_IDLE_READ:
                        # Set up in reset or in the first cycle after it, or held through it
                        ok = C >= 2
                        rdata = None
                    elif ok:
                        if lone:
                            raise ModelError(f"read {cmd} of memory {memory} decoded in a "
                                             "one-cycle reset steps an address the reset cleared")
                        rdata = coef.get((k, word)) if memory == MEM_COEF else None
                    if ok:
                        reg["mem_addr"] = a + 1
                else:
                    ok, rdata = False, 0
            else:
                r = creg[chain]
                c = ch[chain]
                if off == REG_CFR_CTRL:
                    rdata = r["ctrl"]
                    if write and strb == 0xF:
                        new = data & 0x33
                        if (new ^ r["ctrl"]) & 0x30 and (new | r["ctrl"]) & 3:
                            ok = False
                        else:
                            r["ctrl"] = new
                            c["ctrl"].append((C + 1, new))
                elif off in (REG_CFR_THR1, REG_CFR_THR2, REG_CFR_GAIN1, REG_CFR_GAIN2):
                    name = {REG_CFR_THR1: "thr1", REG_CFR_THR2: "thr2",
                            REG_CFR_GAIN1: "gain1", REG_CFR_GAIN2: "gain2"}[off]
                    rdata = r[name]
                    stage_bit = 1 if name[-1] == "1" else 2
                    if write and strb == 0xF:
                        if r["ctrl"] & stage_bit:
                            ok = False
                        else:
                            r[name] = data & 0xFFFF
                            c[name].append((C + 1, r[name]))
                elif off in (REG_CFR_DROP1, REG_CFR_DROP2, REG_CFR_RESID):
                    name = {REG_CFR_DROP1: "drop1", REG_CFR_DROP2: "drop2",
                            REG_CFR_RESID: "resid"}[off]
                    if not write:
                        deferred.append((index, name, chain, setup))
                    elif strb == 0xF:
                        c["clr_" + name].append(C)
                elif off == REG_ACT_CTRL:
                    rdata = r["act"]
                    if write and strb == 0xF:
                        new = data & 0x71
                        old = r["act"]
                        shift_change = (new ^ old) & 0x70
                        if shift_change and not (old & new & 1):
                            ok = False
                        elif (old & 1) and not (new & 1) and not (
                                r["loaded"][active(chain, C)]
                                and (r["loaded"][1 - active(chain, C)] or not swap_due(chain, C))):
                            ok = False
                        else:
                            r["act"] = new
                            c["act"].append((C + 1, new))
                            if shift_change:
                                r["loaded"] = [False, False]
                elif off == REG_ACT_TAPS:
                    rdata = r["taps"]
                    if write and strb == 0xF:
                        if not r["act"] & 1:
                            ok = False
                        else:
                            r["taps"] = data
                            c["taps"].append((C + 1, data))
                            r["loaded"] = [False, False]
                elif off == REG_ACT_STATUS:
                    ok = not write
                    rdata = (active(chain, setup) | (pending(chain, setup) << 1)
                             | (r["loaded"][0] << 2) | (r["loaded"][1] << 3))
                elif off == REG_COMMIT_BEAT:
                    rdata = r["commit_beat"]
                    if write and strb == 0xF:
                        r["commit_beat"] = data
                elif off == REG_GAIN_LIMIT:
                    rdata = r["gain_limit"]
                    if write and strb == 0xF:
                        if (data & 0xFFFF) > 0x7FFF:
                            ok = False
                        else:
                            r["gain_limit"] = data & 0xFFFF
                elif off == REG_COMMIT:
                    rdata = 0
                    if write and strb == 0xF:
                        lane = data & 3
                        shadow_loaded = r["loaded"][1 - active(chain, C)]
                        if pending(chain, C) or lane == 3 or not (r["act"] & 1 or shadow_loaded):
                            ok = False
                        else:
                            ahead = (r["commit_beat"] - (C + 1)) & MAX32
                            late = ahead >= (1 << 31)
                            n, lane = (C + 1, 0) if late else (C + 1 + ahead, lane)
                            b = 1 - active(chain, C)
                            c["commits"].append((C, n, lane, late))
                            c["banks"].append((3 * (n - ACT_NAME_OFS) + lane,
                                               rams.bank(chain, b)))
                else:
                    ok, rdata = False, 0

            if write and strb != 0xF:
                ok = False
            if not ok and not write:
                rdata = 0
            resp[index] = (None if write else rdata, not ok)

        self.resp = resp
        self.deferred = deferred
        self.ch = ch
        self.creg = creg
        self.reg = reg
        self.irq_en = irq_en
        self.irq_clr = irq_clr
        self.rams = rams

    # Datapath

    def datapath(self):
        L = self.L
        Lp = L + 2 * DP_LAT + 8
        nblk = (L + 1) // 2 + 1
        nbeat = 2 * nblk
        self.allocs = []
        self.chain_out = []
        for k in range(CHAINS):
            c = self.ch[k]
            ctrl = timeline(c["ctrl"], 0, Lp)
            thr1 = timeline(c["thr1"], RST_THR, Lp)
            thr2 = timeline(c["thr2"], RST_THR, Lp)
            gain1 = timeline(c["gain1"], GAIN_UNITY, Lp)
            gain2 = timeline(c["gain2"], GAIN_UNITY, Lp)

            x = np.zeros((nbeat, 3, 2), np.int64)
            x[:L] = self.xin[:, k]
            x = x.reshape(-1, 2)

            writes = c["pulse_writes"]
            write_cycles = [w[0] for w in writes]
            cache = {}

            def pulse_at(cycle, writes=writes, write_cycles=write_cycles, k=k, cache=cache):
                n = bisect.bisect_right(write_cycles, cycle)
                if n not in cache:
                    h = self.rams0.pulse[k].copy()
                    known = self.rams0.pulse_known[k].copy()
                    for _, tap, val in writes[:n]:
                        h[tap] = val
                        known[tap] = True
                    cache[n] = h if known.all() else None
                return n, cache[n]

            stage_alloc = []
            for stage, (thr, gain, bit) in enumerate(((thr1, gain1, 1), (thr2, gain2, 2))):
                entry = 2 * np.arange(nblk) + IN_LAT + STAGE_LAT * stage
                alloc_cycle = entry + ALLOC_LAT
                en = (ctrl[entry] & bit) != 0
                win = ((ctrl[entry] >> 4) & 3) + 1
                self._check_stable(x, en, entry, alloc_cycle, thr, gain, ctrl, k, stage)
                x, drops, allocs = cfr_stage(
                    x, en, thr[entry], gain[entry], win,
                    lambda j, cyc=alloc_cycle: pulse_at(int(cyc[j])))
                stage_alloc.append((alloc_cycle, drops, allocs))
            self.allocs.append([[int(a[0][blk[0]]) for blk in a[2]] for a in stage_alloc])
            self.chain_out.append((x, stage_alloc, ctrl, thr2))

    def _check_stable(self, x, en, entry, alloc_cycle, thr, gain, ctrl, k, stage):
        """Refuse blocks whose result depends on when the search samples T or g.

        A block takes the window at its entry, as it takes the enable bit. A
        window change is accepted two cycles after both stages are off, while
        the last enabled blocks are still in the search, and we give those
        blocks the window they were enabled with.
        """
        changed = en & ((thr[entry] != thr[alloc_cycle]) | (gain[entry] != gain[alloc_cycle]))
        if not changed.any():
            return
        p = np.concatenate([np.zeros(4, np.int64), power(x), np.zeros(10, np.int64)])
        for j in np.nonzero(changed)[0]:
            outcomes = []
            W = ((ctrl[entry[j]] >> 4) & 3) + 1
            for cyc in (entry[j], alloc_cycle[j]):
                T = thr[cyc]
                seg = p[6 * j:6 * j + 14]
                q = qualify(seg, T, W)[4:10]
                pw = np.where(q, seg[4:10], -1)
                pick = int(np.argmax(pw))
                alpha = cordic_alpha(x[6 * j + pick, 0], x[6 * j + pick, 1], T, gain[cyc])
                outcomes.append((int(q.sum()), pick if q.any() else -1,
                                 tuple(int(a) for a in alpha) if q.any() else None))
            if outcomes[0] != outcomes[1]:
                raise ModelError(
                    f"chain {k} stage {stage + 1} block {j}: a threshold or gain write "
                    "lands while the block is in the search, so write them at least "
                    "36 cycles after disabling the stage")

    def actuator_and_events(self):
        L = self.L
        Lp = L + 2 * DP_LAT + 8
        self.dac = np.zeros((L, CHAINS, 3, 2), np.int64)
        self.dac_valid = np.zeros((L, CHAINS), bool)
        self.events = np.zeros((16, L + 1), np.int64)
        self.counters = np.zeros((CHAINS, 3, L + 1), np.int64)
        for k in range(CHAINS):
            x, stage_alloc, ctrl, thr2 = self.chain_out[k]
            c = self.ch[k]
            nbeat = len(x) // 3
            acc = np.zeros(nbeat, bool)
            acc[:L] = self.accepted[:, k]
            name = np.arange(nbeat) + ACT_NAME_OFS

            act = timeline(c["act"], RST_ACT_CTRL, Lp + nbeat)
            taps = timeline(c["taps"], RST_ACT_TAPS, Lp + nbeat)
            bypass = (act[name] & 1) != 0
            shift = (act[name] >> 4) & 7
            starts = [b[0] for b in c["banks"]]
            sample = np.arange(len(x))
            bank_id = np.searchsorted(starts, sample, side="right") - 1
            banks = [b[1] for b in c["banks"]]
            need = np.repeat(acc & ~bypass, 3)
            need[3 * max(L - DP_LAT, 0):] = False

            z, sat = actuator(x, np.repeat(shift, 3), np.repeat(taps[name], 3),
                              bank_id, banks, need)
            z = np.where(np.repeat(bypass, 3)[:, None], x, z)
            sat &= need
            z = np.where(np.repeat(acc, 3)[:, None], z, 0)
            z = z.reshape(nbeat, 3, 2)

            nout = max(L - DP_LAT, 0)
            self.dac[DP_LAT:, k] = z[:nout]
            self.dac_valid[DP_LAT:, k] = acc[:nout]

            def add(row, cycles, counts):
                cycles = np.asarray(cycles, np.int64)
                counts = np.broadcast_to(np.asarray(counts, np.int64), cycles.shape)
                keep = (cycles < L) & (counts > 0)
                np.add.at(row, cycles[keep], counts[keep])

            en2 = (ctrl[name] & 2) != 0
            T2 = thr2[name]
            B = T2 + (T2 >> 4)
            resid = ((power(x).reshape(nbeat, 3) > (B * B)[:, None]).sum(axis=1)
                     * (acc & en2))
            drops1 = stage_alloc[0][1]
            drops2 = stage_alloc[1][1]
            drop1_cycles = 2 * np.arange(len(drops1)) + EV_DROP1
            drop2_cycles = 2 * np.arange(len(drops2)) + EV_DROP2
            add(self.counters[k, 0], drop1_cycles, drops1)
            add(self.counters[k, 1], drop2_cycles, drops2)
            add(self.counters[k, 1], name - ACT_NAME_OFS + EV_RESID, resid)
            add(self.counters[k, 2], name - ACT_NAME_OFS + EV_RESID, resid)
            add(self.events[IRQ_ACT_SAT + k], np.arange(nbeat) + EV_SAT,
                sat.reshape(nbeat, 3).any(axis=1))
            add(self.events[IRQ_CFR_DROP + k], drop1_cycles, drops1)
            add(self.events[IRQ_CFR_DROP + k], drop2_cycles, drops2)
            if RESID_SETS_DROP_IRQ:
                add(self.events[IRQ_CFR_DROP + k], name - ACT_NAME_OFS + EV_RESID, resid)
            add(self.events[IRQ_CFR_RESID + k], name - ACT_NAME_OFS + EV_RESID, resid)
            add(self.events[IRQ_LATE_COMMIT + k],
                [cm[0] + EV_LATE for cm in c["commits"] if cm[3]], 1)

        # counters and status by cycle
        self.cnt_cum = np.concatenate([np.zeros((CHAINS, 3, 1), np.int64),
                                       np.cumsum(self.counters, axis=2)], axis=2)
        self.ev_cum = np.concatenate([np.zeros((16, 1), np.int64),
                                      np.cumsum(self.events, axis=1)], axis=1)
        self.clr_by_bit = [[C for C, bits in self.irq_clr if bits >> b & 1] for b in range(16)]
        ks = np.arange(L)
        status = np.zeros((16, L), bool)
        for b in range(16):
            status[b] = _count_since_vec(self.ev_cum[b], self.clr_by_bit[b], ks) > 0
        enable = timeline(self.irq_en, 0, L)
        bits = (enable[None, :] >> np.arange(16)[:, None]) & 1
        self.irq = (status & (bits != 0)).any(axis=0)

        for index, kind, chain, cyc in self.deferred:
            if kind == "status":
                value = 0
                for b in range(16):
                    if _count_since(self.ev_cum[b], self.clr_by_bit[b], cyc) > 0:
                        value |= 1 << b
            else:
                row = {"drop1": 0, "drop2": 1, "resid": 2}[kind]
                value = min(_count_since(self.cnt_cum[chain, row],
                                         self.ch[chain]["clr_" + kind], cyc), MAX32)
            self.resp[index] = (value, False)

    def state(self):
        L = self.L
        out = {"beat_count": L - 1, "irq_enable": self.reg["irq_en"], "chains": []}
        status = 0
        for b in range(16):
            if _count_since(self.ev_cum[b], self.clr_by_bit[b], L) > 0:
                status |= 1 << b
        out["irq_status"] = status
        for k in range(CHAINS):
            c = self.ch[k]
            active = sum(1 for _, n, _, _ in c["commits"] if n + 1 <= L) & 1
            out["chains"].append(dict(
                cfr_ctrl=self.creg[k]["ctrl"], act_ctrl=self.creg[k]["act"],
                act_taps=self.creg[k]["taps"], active_bank=active,
                loaded=list(self.creg[k]["loaded"]),
                drop1=min(_count_since(self.cnt_cum[k, 0], c["clr_drop1"], L), MAX32),
                drop2=min(_count_since(self.cnt_cum[k, 1], c["clr_drop2"], L), MAX32),
                resid=min(_count_since(self.cnt_cum[k, 2], c["clr_resid"], L), MAX32),
                allocs=[len(a) for a in self.allocs[k]],
                commits=[(n, lane, late) for _, n, lane, late in c["commits"]]))
        return out


class SbdModel:
    """Transaction-level model of the whole block, cycle-accurate at the ports."""

    def run(self, tvalid, tdata, cmds, init_reset=None):
        """Simulate N cycles from the first cycle after power-on reset.

        tvalid (N, 4) bool, tdata (N, 4, 3, 2) int (I, Q of each lane), cmds a
        list of ('W', C, addr, data[, strb]), ('R', C, addr) and
        ('RST', C, n) sorted by cycle, init_reset the cycles of the power-on
        reset (None for the benches' default). Returns a dict with dac_valid (N, 4),
        dac_data (N, 4, 3, 2), irq (N,), apb (aligned with cmds, (rdata,
        slverr) or None for RST, rdata None after writes and where the read
        value is undefined) and state. RAM contents start unknown, and a
        ModelError is raised if an output would depend on them.
        """
        tvalid = np.asarray(tvalid, bool)
        tdata = np.asarray(tdata, np.int64)
        N = len(tvalid)
        if tvalid.shape != (N, CHAINS) or tdata.shape != (N, CHAINS, LANES, 2):
            raise ValueError("tvalid must be (N, 4) and tdata (N, 4, 3, 2)")
        if tdata.size and (tdata.min() < -32768 or tdata.max() > 32767):
            raise ValueError("tdata must hold 16-bit values")
        self.rams = _Rams()

        last = None
        bounds = []
        seg_start = 0
        seg_cmds = []
        reset_length = init_reset or INIT_RESET
        for index, cmd in enumerate(cmds):
            if last is not None and cmd[1] < last:
                raise ValueError("commands must be sorted by cycle")
            last = cmd[1]
            if cmd[0] == "RST":
                bounds.append((seg_start, cmd[1], seg_cmds, reset_length == 1))
                seg_start = cmd[1] + cmd[2]
                seg_cmds = []
                reset_length = cmd[2]
            else:
                # A one-cycle reset leaves the registers as they were in its cycle.
                # The segment decides a MEM_DATA read there.
                if (cmd[0] == "R" and cmd[1] == seg_start and reset_length == 1
                        and cmd[2] & 0xFFFC != REG_MEM_DATA):
                    raise ModelError(f"read {cmd} has its setup phase in a one-cycle reset")
                if seg_cmds and cmd[1] - seg_cmds[-1][1][1] < 2:
                    raise ValueError("APB commands must be at least 2 cycles apart")
                seg_cmds.append((index, cmd))
        bounds.append((seg_start, N, seg_cmds, reset_length == 1))

        dac_valid = np.zeros((N, CHAINS), bool)
        dac_data = np.zeros((N, CHAINS, LANES, 2), np.int64)
        irq = np.zeros(N, bool)
        apb = [None] * len(cmds)
        seg = None
        mem_addr = None
        for start, end, seg_cmds, lone_reset in bounds:
            end = min(end, N)
            if end <= start:
                continue
            L = end - start
            acc = tvalid[start:end].copy()
            acc[0] = False
            xin = np.where(acc[:, :, None, None], tdata[start:end], 0)
            seg = _Segment(start, L, seg_cmds, acc, xin, self.rams, lone_reset, mem_addr)
            self._settle(seg)
            mem_addr = seg.reg["mem_addr"]
            self.rams = seg.rams
            dac_valid[start:end] = seg.dac_valid
            dac_data[start:end] = seg.dac
            irq[start:end] = seg.irq
            for index, _ in seg_cmds:
                apb[index] = seg.resp[index]

        return dict(dac_valid=dac_valid, dac_data=dac_data, irq=irq, apb=apb,
                    state=seg.state() if seg else {})

    def _settle(self, seg):
        # Assume every PULSE_DATA write that passes the register rules is
        # accepted, then correct the decisions from the busy flags of the
        # datapath. Decisions before the first mismatch are final, so this
        # ends after at most one pass per write.
        while True:
            seg.walk()
            seg.datapath()
            checks = sorted((C, index, k) for k in range(CHAINS)
                            for index, C in seg.ch[k]["pulse_checks"])
            changed = False
            for C, index, k in checks:
                busy = any(A + 1 <= C <= A + BUSY_CYCLES
                           for stage in seg.allocs[k] for A in stage)
                if seg.pulse_ok.get(index, True) == busy:
                    seg.pulse_ok[index] = not busy
                    changed = True
            if not changed:
                seg.actuator_and_events()
                return
