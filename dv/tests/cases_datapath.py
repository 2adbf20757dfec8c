"""Transmit datapath corners: swaps with index taps, commit edges, gap events, counter clashes."""
import numpy as np

from cases_directed import (ACT_CTRL, ACT_STATUS, ACT_TAPS, CFR_CTRL, CFR_DROP1, CFR_DROP2,
                            CFR_GAIN1, CFR_GAIN2, CFR_RESID, CFR_THR1, CFR_THR2, CHAINS, COMMIT,
                            COMMIT_BEAT,
                            DP_LAT, GAIN_UNITY, IRQ_ENABLE, IRQ_STATUS, LANES, NAME_OFS,
                            PULSE_ADDR, PULSE_DATA, TBL_ADDR, TBL_GAIN, TBL_SLOPE, Case,
                            apb_value, cfr_pulse, cfr_setup, commit, first_bank,
                            load_cfr_pulse, load_pulse, load_tables, reg, require, smooth_tables,
                            spec_actuator, spec_alpha, spec_isolated, spec_qualified, status_read,
                            word)
from sbd_model import cfr_stage

# Every index tap 0 to 3 and every data tap, table t in bits [4t+3:4t]
TAPS_ALL = 0x369CFA50

# Event cycles of the interface specification, visible one cycle later
DROP1_EVENT = 37
DROP2_EVENT = 105
SAMPLE_EVENT = DP_LAT

ACT_SAT_BITS = 0x000F
LATE_BITS = 0xF000


def actuator_reference(case, chain, taps, phases, bypass):
    """Spec output of one chain from its bank phases and bypass changes.

    phases: (first sample, tables) in order, the first at sample 0. bypass:
    (first beat name, flag) in order, bypass set before the first one.
    """
    x = case.stream(chain)
    outs = [spec_actuator(x, taps, 0, t[:, :, 0], t[:, :, 1])[0] for _, t in phases]
    starts = [start for start, _ in phases]
    phase = np.searchsorted(starts, np.arange(len(x)), side="right") - 1
    z = np.choose(phase[:, None], outs)
    names = np.arange(len(x)) // LANES + NAME_OFS
    bypassed = np.ones(len(x), bool)
    for name, flag in bypass:
        bypassed[names >= name] = flag
    z = np.where(bypassed[:, None], x, z)
    return z.reshape(-1, LANES, 2)


def require_output(result, case, chain, z, first_beat=0):
    """DAC output of accepted beats from first_beat on equals the reference z."""
    last = case.cycles - DP_LAT
    out = result["dac_data"][DP_LAT + first_beat:, chain]
    want = z[first_beat:last]
    accepted = case.tvalid[first_beat:last, chain].copy()
    if first_beat == 0:
        accepted[0] = False
    want = np.where(accepted[:, None, None], want, 0)
    bad = np.nonzero((out != want).any(axis=(1, 2)))[0]
    require(len(bad) == 0, f"chain {chain} model output differs from the spec reference "
            f"from beat {first_beat + bad[0] if len(bad) else 0}")


def swap_taps():
    """Swaps in every lane with index taps 0 to 3, a late swap back, a write to the freed bank."""
    case = Case(2100, 31)
    case.noise(range(CHAINS), 0, case.cycles, 7000)
    for k in range(CHAINS):
        case.write(reg(k, ACT_TAPS), TAPS_ALL)
    first = [smooth_tables(case.rng) for _ in range(CHAINS)]
    second = [smooth_tables(case.rng, main=13000) for _ in range(CHAINS)]
    first_bank(case, first)
    bypass = [[(case.write(reg(k, ACT_CTRL), 0) + 1, False)] for k in range(CHAINS)]
    for k in range(CHAINS):
        load_tables(case, k, second[k])
    for k in range(CHAINS):
        case.read(reg(k, ACT_STATUS), 0b1101)
    phases = [[(0, first[k])] for k in range(CHAINS)]

    def swap(chain, name, lane, tables):
        phases[chain].append((3 * (name - NAME_OFS) + lane, tables))

    # Points ten beats apart, in lanes 0, 1, 2 and 2
    base = case.now + 40
    requests = []
    for k, lane in enumerate((0, 1, 2, 2)):
        C, n = commit(case, k, lane, beat=base + 10 * k)
        requests.append((C, n))
        swap(k, n, lane, second[k])
    n0, n1, n2, n3 = (n for _, n in requests)

    # A new COMMIT_BEAT leaves the pending point of chain 3 where it was
    case.write(reg(3, COMMIT_BEAT), n3 - 6)
    case.read(reg(3, COMMIT_BEAT), n3 - 6)
    new_entry = ((15000, -2000), (120, 40))
    case.write(TBL_ADDR, 2 << 12)
    case.write(TBL_GAIN, word(new_entry[0]))
    case.tbl_gain = word(new_entry[0])

    # Chain 0 refused at n + 3, chain 1 accepted at n + 4 with its old point, so late
    case.write(reg(0, COMMIT), 1, err=True, at=n0 + 3)
    status_read(case, 0, n0 + 5, requests[0][0], n0, 1)
    late = case.write(reg(1, COMMIT), 2, at=n1 + 4)
    swap(1, late + 1, 0, first[1])
    status_read(case, 1, late + 2, late, late + 1, 0)
    status_read(case, 1, late + 6, late, late + 1, 0)

    # Chain 2 writes entry 0 of table 0 into the freed bank at n + 4
    case.write(TBL_SLOPE, word(new_entry[1]), at=n2 + 4)
    case.read(TBL_ADDR, 2 << 12 | 1)

    # Chain 3 bypassed over the beat of its swap
    bypass[3].append((case.write(reg(3, ACT_CTRL), 1, at=n3 - 1) + 1, True))
    bypass[3].append((case.write(reg(3, ACT_CTRL), 0, at=n3 + 1) + 1, False))

    # Back to the first tables, chain 2 with its new entry
    case.skip_to(n3 + 10)
    patched = first[2].copy()
    patched[0, 0] = new_entry
    for k, lane, tables in ((0, 2, first[0]), (2, 1, patched), (3, 0, first[3])):
        _, n = commit(case, k, lane, ahead=15)
        swap(k, n, lane, tables)

    case.skip_to(case.cycles - 30)
    for k, value in enumerate((0b1101, 0b1101, 0b1101, 0b1101)):
        case.read(reg(k, ACT_STATUS), value)
    case.read(IRQ_STATUS, 0x2000, mask=LATE_BITS | ACT_SAT_BITS)

    def check(result):
        for k in range(CHAINS):
            z = actuator_reference(case, k, TAPS_ALL, phases[k], bypass[k])
            require_output(result, case, k, z)
    case.checks.append(check)
    return case.finish()


def commit_edges():
    """Bypass cleared as the swap makes a loaded bank active, earliest lanes, points 2^31 ahead."""
    case = Case(1500, 32)
    case.noise(range(CHAINS), 0, case.cycles, 7000)
    tables = [smooth_tables(case.rng) for _ in range(CHAINS)]
    other = [smooth_tables(case.rng, main=14000) for _ in range(CHAINS)]
    phases = [[(0, tables[k])] for k in range(CHAINS)]
    bypass = [[] for _ in range(CHAINS)]

    # Chains 0 and 1 swap out of an unloaded bank 0, bypass cleared in cycles n and n + 1
    for k in (0, 1):
        load_tables(case, k, tables[k])
    base = case.now + 30
    for k, lane in ((0, 2), (1, 0)):
        commit(case, k, lane, beat=base + k)
    case.write(reg(0, ACT_CTRL), 0, err=True, at=base)
    bypass[1].append((case.write(reg(1, ACT_CTRL), 0, at=base + 2) + 1, False))
    bypass[0].append((case.write(reg(0, ACT_CTRL), 0, at=base + 4) + 1, False))
    case.read(reg(0, ACT_STATUS), 0b1001, at=base + 6)
    case.read(reg(1, ACT_STATUS), 0b1001)

    # Chains 2 and 3 swap at lanes 1 and 2 of the earliest beat, which is not late
    for k in (2, 3):
        load_tables(case, k, tables[k])
        _, n = commit(case, k, 0, ahead=3)
    case.skip_to(n + 5)
    for k in (2, 3):
        bypass[k].append((case.write(reg(k, ACT_CTRL), 0) + 1, False))
        load_tables(case, k, other[k])
    for k, lane in ((2, 1), (3, 2)):
        C, n = commit(case, k, lane, ahead=1)
        require(n == C + 1, "earliest point is not the beat after the COMMIT write")
        phases[k].append((3 * (n - NAME_OFS) + lane, other[k]))
        status_read(case, k, C + 2, C, n, 1)
    case.skip_to(case.now + 6)
    case.read(IRQ_STATUS, 0, mask=LATE_BITS)

    # A point exactly 2^31 beats after C + 1 is earlier, one beat less is not
    C, n = commit(case, 2, 2, ahead=(1 << 31) + 1)
    phases[2].append((3 * (C + 1 - NAME_OFS), tables[2]))
    status_read(case, 2, C + 2, C, C + 1, 0)
    C3, _ = commit(case, 3, 1, ahead=1 << 31)
    case.skip_to(case.now + 10)
    case.read(IRQ_STATUS, 0x4000, mask=LATE_BITS)
    case.read(reg(3, ACT_STATUS), 0b1110)
    case.write(reg(3, COMMIT), 0, err=True)
    case.write(TBL_ADDR, 3 << 12 | 7)
    case.write(TBL_SLOPE, 0x00100010, err=True)
    case.read(TBL_ADDR, 3 << 12 | 7)

    # Another chain still takes table writes
    case.write(TBL_ADDR, 0 << 12 | 5 << 6 | 9)
    case.write(TBL_SLOPE, 0x00100010)
    case.read(TBL_ADDR, 0 << 12 | 5 << 6 | 10)

    # Taps written in bypass while the commit is pending unload both banks
    bypass[3].append((case.write(reg(3, ACT_CTRL), 1) + 1, True))
    case.write(reg(3, ACT_TAPS), 0x76543211)
    case.read(reg(3, ACT_STATUS), 0b0010)
    case.write(reg(3, ACT_CTRL), 0, err=True)

    case.skip_to(case.cycles - 20)
    for k, value in enumerate((0b1101, 0b1001, 0b1101, 0b0010)):
        case.read(reg(k, ACT_STATUS), value)
    case.read(IRQ_STATUS, 0x4000, mask=LATE_BITS | ACT_SAT_BITS)

    def check(result):
        for k in range(CHAINS):
            z = actuator_reference(case, k, 0x76543210, phases[k], bypass[k])
            require_output(result, case, k, z)
    case.checks.append(check)
    return case.finish()


def gap_events():
    """Values above the bound or saturating in TDD gaps count no residual and no ACT_SAT."""
    case = Case(1800, 33)
    rng = case.rng
    pulse = load_cfr_pulse(case, (0, 2))

    # Chain 0: stage 2 with 2.7 times the unit gain, so its pulses overshoot into the gaps
    case.write(reg(0, CFR_THR2), 1000)
    case.write(reg(0, CFR_GAIN2), 0xFFFF)
    case.write(reg(0, CFR_CTRL), 0x02)
    case.bounds.append((0, 1000))

    # Chain 2: the stage 1 overshoot in a gap is a peak for stage 2
    case.write(reg(2, CFR_THR1), 3000)
    case.write(reg(2, CFR_GAIN1), 0xFFFF)
    case.write(reg(2, CFR_THR2), 3000)
    case.write(reg(2, CFR_CTRL), 0x03)
    case.bounds.append((2, 3000))

    # Chain 1: every table on data tap 1, table 0 at gain 2, so z(n) = 2 x(n - 1)
    case.write(reg(1, ACT_TAPS), 0x11111111)
    for t in range(8):
        for entry in (0, 37):
            case.write(TBL_ADDR, 1 << 12 | t << 6 | entry)
            gain = word((32767, 0) if t == 0 else (0, 0))
            if gain != case.tbl_gain:
                case.write(TBL_GAIN, gain)
                case.tbl_gain = gain
            case.write(TBL_SLOPE, 0)
    _, n = commit(case, 1, 0, ahead=3)
    case.skip_to(n + 5)
    case.write(reg(1, ACT_CTRL), 0)
    case.write(IRQ_ENABLE, 0x0FFF)

    start = case.now + 4
    stop = case.cycles - DP_LAT - 60
    case.noise([0], start, stop, 400)
    case.noise([2], start, stop, 1000)
    for k in (0, 2):
        for index, beat in enumerate(range(start + 20, stop - 40, 40)):
            angle = rng.uniform(0, 2 * np.pi)
            value = (round(20000 * np.cos(angle)), round(20000 * np.sin(angle)))
            if index % 2 == 0:
                case.put(k, 3 * beat + 2, value)
                case.gap(k, beat + 1, beat + 4)
            else:
                case.put(k, 3 * beat, value)
                case.gap(k, beat - 3, beat)

    # Chain 1: a loud last lane before every gap, then one accepted beat after another
    gaps_end = stop - 40
    for beat in range(start, gaps_end, 6):
        case.put(1, 3 * beat, (1000, 0))
        case.put(1, 3 * beat + 1, (0, 1000))
        case.put(1, 3 * beat + 2, (25000, 0))
        case.gap(1, beat + 1, beat + 3)
    case.read(IRQ_STATUS, 0, mask=0x2, at=gaps_end + SAMPLE_EVENT + 4)
    loud = gaps_end + 4
    for beat in (loud, loud + 1):
        case.put(1, 3 * beat + 2, (25000, 0))
    case.read(IRQ_STATUS, 0, mask=0x2, at=loud + 2 + SAMPLE_EVENT)
    case.read(IRQ_STATUS, 0x2, mask=0x2, at=loud + 4 + SAMPLE_EVENT)

    case.skip_to(case.cycles - 30)
    for k in (0, 2):
        case.read(reg(k, CFR_DROP2))
        case.read(reg(k, CFR_RESID))
    case.read(IRQ_STATUS)

    def check(result):
        # The case only means something if the gaps hold values above the bound
        x = case.stream(0).reshape(-1, 6, 2)
        blocks = len(x)
        y, _, _ = cfr_stage(x.reshape(-1, 2), np.ones(blocks, bool), np.full(blocks, 1000),
                            np.full(blocks, 0xFFFF), np.ones(blocks, np.int64), pulse)
        gap = ~np.repeat(case.tvalid[:, 0], LANES)[:len(y)]
        gap[:3 * start] = False
        loud_gap = (y[:, 0] ** 2 + y[:, 1] ** 2 > 1062 ** 2) & gap
        require(loud_gap.sum() > 50, f"only {loud_gap.sum()} gap samples above the bound")
    case.checks.append(check)
    return case.finish()


def block_drops(x, T, W):
    """Drops of every block of an always-enabled stage from the design description."""
    p = x[:, 0] * x[:, 0] + x[:, 1] * x[:, 1]
    n = len(p)
    at = lambda i: int(p[i]) if 0 <= i < n else 0
    qualified = [at(i) > T * T and all(at(i) > at(i - k) for k in range(1, W + 1))
                 and all(at(i) >= at(i + k) for k in range(1, W + 1)) for i in range(n)]
    free_from = [0] * 6
    drops = np.zeros(n // 6, np.int64)
    for j in range(n // 6):
        count = sum(qualified[6 * j:6 * j + 6])
        if not count:
            continue
        gen = next((g for g in range(6) if free_from[g] <= j), None)
        if gen is None:
            drops[j] = count
        else:
            free_from[gen] = j + 26
            drops[j] = count - 1
    return drops


def counter_collide():
    """Stage 2 drops and residual samples in the same cycle, clears in that cycle, drop timing."""
    case = Case(1500, 34)
    load_cfr_pulse(case, range(3))

    # Chain 0: both stages at gain 0 on a plateau above the bound with two peaks a block
    T = 8000
    for offset, value in ((CFR_THR1, T), (CFR_THR2, T), (CFR_GAIN1, 0), (CFR_GAIN2, 0)):
        case.write(reg(0, offset), value)
    case.write(reg(0, CFR_CTRL), 0x03)
    case.write(IRQ_ENABLE, 0x0111)
    start = case.now + 2
    start += start & 1
    stop = case.cycles - DP_LAT - 40
    case.tdata[start:stop, 0, :, 0] = 9000
    case.tvalid[start:stop, 0] = True
    for beat in range(start, stop, 2):
        case.put(0, 3 * beat, (12000, 0))
        case.put(0, 3 * beat + 4, (0, 12000))

    x = case.stream(0)
    drops = block_drops(x, T, 1)
    B = T + (T >> 4)
    resid = ((x[:, 0] ** 2 + x[:, 1] ** 2 > B * B).reshape(-1, LANES).sum(axis=1)
             * case.tvalid[:, 0])
    resid[0] = 0
    events = {"drop1": np.zeros(case.cycles + 1, np.int64),
              "drop2": np.zeros(case.cycles + 1, np.int64),
              "resid": np.zeros(case.cycles + 1, np.int64)}
    for j, count in enumerate(drops):
        for name, at in (("drop1", 2 * j + DROP1_EVENT), ("drop2", 2 * j + DROP2_EVENT)):
            if at <= case.cycles:
                events[name][at] += count
    for c, count in enumerate(resid):
        if c + SAMPLE_EVENT <= case.cycles:
            events["drop2"][c + SAMPLE_EVENT] += count
            events["resid"][c + SAMPLE_EVENT] += count

    def spec_count(name, clear, at):
        """Counter read in cycle at, setup phase at - 1, after a clear written at clear."""
        return int(events[name][clear:at - 1].sum())

    # Clears in the steady state, in an odd cycle where both increments land and an even one
    steady = start + DP_LAT + 80
    case.skip_to(steady - (steady & 1) + 1)
    for name, offset in (("drop2", CFR_DROP2), ("drop2", CFR_DROP2), ("resid", CFR_RESID),
                         ("drop1", CFR_DROP1), ("drop1", CFR_DROP1)):
        clear = case.write(reg(0, offset), 0)
        case.read(reg(0, offset), spec_count(name, clear, clear + 2))
        case.skip_to(case.now + 1)
        require(events[name][clear] > 0 or name != "drop2" or clear % 2 == 0,
                "no stage 2 drop in the clear cycle")
    clear = case.write(reg(0, CFR_DROP2), 0)
    case.skip_to(clear + 60)
    case.read(reg(0, CFR_DROP2), spec_count("drop2", clear, case.now))
    case.write(IRQ_STATUS, 0x0110)
    case.read(IRQ_STATUS, 0x0110, mask=0x0111)
    odd = [c for c in range(1, case.cycles) if events["drop2"][c] > events["resid"][c] > 0]
    require(len(odd) > 100, "stage 2 drops and residual samples rarely share a cycle")

    # Chains 1 and 2: one stage 2 drop, read in the cycle before it is visible and in the first
    # cycle it is
    case.write(reg(1, CFR_THR2), 10000)
    case.write(reg(2, CFR_THR2), 10000)
    case.write(reg(1, CFR_CTRL), 0x02)
    case.write(reg(2, CFR_CTRL), 0x02)
    j = case.now // 2 + 8
    for k, block in ((1, j), (2, j + 1)):
        case.tvalid[2 * block - 4:2 * block + 60, k] = True
        case.put(k, 6 * block + 1, (9000, 12000))
        case.put(k, 6 * block + 4, (6180, 8240))
    case.read(reg(1, CFR_DROP2), 0, at=2 * j + DROP2_EVENT + 1)
    case.read(reg(2, CFR_DROP2), 1, at=2 * (j + 1) + DROP2_EVENT + 2)

    # A stage 2 drop alone raises CFR_DROP
    case.skip_to(case.cycles - 20)
    for k in (1, 2):
        case.read(reg(k, CFR_DROP2), 1)
        case.read(reg(k, CFR_RESID), 0)
    case.read(IRQ_STATUS, 0x0060, mask=0x0666)
    return case.finish()


def first_beat_cfr():
    """CFR on from the first cycle after reset, a peak on the first accepted beat, loud history."""
    case = Case(1500, 35)
    pulse = load_cfr_pulse(case)
    case.write(reg(2, CFR_THR1), 9000)
    case.write(reg(2, CFR_CTRL), 0x01)

    # Full-scale history on every chain right up to the reset, stage 1 of chain 2 playing
    rst = case.now + 200
    loud = case.now + 2
    case.tdata[loud:rst + 3, :, :] = -32768
    case.tvalid[loud:rst + 3, :] = True
    case.tdata[loud:rst + 3, 2, :] = -20000
    for beat in range(loud + 20, rst, 7):
        case.put(2, 3 * beat + beat % 3, (30000, -12000))
    case.reset(rst, 2)
    first = rst + 2

    # Chain 1 stage 1 window 1 from block 0, with the setup phase in the last reset cycle.
    # Chain 0 stage 2 window 4 and chain 3 stage 2 also from block 0, chain 3 stage 1 later.
    case.now = first
    case.write(reg(1, CFR_CTRL), 0x01)
    case.write(reg(0, CFR_CTRL), 0x30)
    case.write(reg(0, CFR_CTRL), 0x32)
    case.write(reg(3, CFR_CTRL), 0x03)
    case.tvalid[first + 1:first + 200, :] = True
    case.tdata[first + 1:first + 200] = 0
    peak = (32767, 32767)
    for k in range(CHAINS):
        case.tdata[first + 1, k] = [peak, (200, 0), (0, 200)]
        case.tdata[first + 40, k] = [(300, 0), peak, (0, 300)]

    case.skip_to(case.cycles - 30)
    for k in range(CHAINS):
        case.read(reg(k, CFR_DROP1), 0)
        case.read(reg(k, CFR_DROP2), 0)

    def check(result):
        stages = {0: ([2], [2]), 1: ([1], [1]), 2: ([], []), 3: ([2], [1, 2])}
        for k in range(CHAINS):
            for index, (beat, lane) in enumerate(((first + 1, 0), (first + 40, 1))):
                want = peak
                for T in [0x7FFF] * len(stages[k][index]):
                    want = spec_isolated(want, T, GAIN_UNITY, pulse[64])
                out = tuple(int(v) for v in result["dac_data"][beat + DP_LAT, k, lane])
                require(out == tuple(want), f"chain {k} peak at beat {beat - first}: model {out}, "
                        f"spec {tuple(want)}")
    case.checks.append(check)
    return case.finish()


def pulse_read_busy():
    """PULSE_DATA reads and refused writes while generators of every chain play."""
    case = Case(2600, 36)
    pulses = [cfr_pulse(0.02 * k) for k in range(CHAINS)]
    for k in range(CHAINS):
        load_pulse(case, k, pulses[k])
    for k in range(CHAINS):
        case.write(reg(k, CFR_THR1), 9000)
        case.write(reg(k, CFR_THR2), 8000)
        case.write(reg(k, CFR_CTRL), 0x03)
        case.bounds.append((k, 8000))
    start = case.now + 4
    stop = case.cycles - DP_LAT - 20
    case.noise(range(CHAINS), start, stop, 3000)
    for k in range(CHAINS):
        for index, beat in enumerate(range(start + 5 + k, stop - 10, 9)):
            angle = case.rng.uniform(0, 2 * np.pi)
            amplitude = case.rng.uniform(14000, 24000)
            case.put(k, 3 * beat + index % 3, (round(amplitude * np.cos(angle)),
                                               round(amplitude * np.sin(angle))))

    # Every tap of every chain read back while the pulses play, with a refused write per chain
    case.skip_to(start + 60)
    for k in range(CHAINS):
        case.write(PULSE_ADDR, k << 12 | 100)
        for tap in list(range(100, 128)) + list(range(0, 100)):
            if tap == 10:
                case.write(PULSE_DATA, 0x7FFF7FFF, err=True)
                continue
            case.read(PULSE_DATA, word(pulses[k][tap]))
        case.read(PULSE_ADDR, k << 12 | 100)
    require(case.now < stop - DP_LAT, "pulse reads run past the traffic")

    case.skip_to(case.cycles - 30)
    for k in range(CHAINS):
        case.read(reg(k, CFR_DROP2))
        case.read(reg(k, CFR_RESID))
    return case.finish()


def bound_change():
    """The CFR bound follows a threshold written just before stage 2 is enabled."""
    case = Case(900, 37)
    case.write(reg(0, CFR_THR2), 20000)
    case.write(reg(1, CFR_THR2), 16000)

    # A flat plateau never qualifies, so nothing is cancelled or dropped
    plateau_start = case.now + 2
    case.tdata[plateau_start:, 0:2, :, 0] = 18000
    case.tvalid[plateau_start:case.cycles - DP_LAT - 40, 0:2] = True
    case.skip_to(plateau_start + 300)
    change = case.write(reg(0, CFR_THR2), 16000)
    case.write(reg(1, CFR_THR2), 20000)
    enable = case.write(reg(0, CFR_CTRL), 0x02)
    require(enable == change + 4, "enable not where planned")
    case.write(reg(1, CFR_CTRL), 0x02, at=enable + 2)

    # From the enable at C the check covers beats c >= C - 136, all above 16000 + 1000
    last = case.cycles - DP_LAT - 40
    counted = 3 * (last - max(enable - 136, plateau_start))
    case.skip_to(case.cycles - 30)
    case.read(reg(0, CFR_RESID), counted)
    case.read(reg(1, CFR_RESID), 0)
    case.read(reg(0, CFR_DROP2), counted)
    case.read(reg(1, CFR_DROP2), 0)
    case.read(IRQ_STATUS, 0x0110, mask=0x0330)
    return case.finish()


def threshold_range():
    """Thresholds of 0x8000 and above, where T^2 and B^2 need 32 and 34 bits."""
    case = Case(1900, 38)
    pulse = load_cfr_pulse(case)

    # chain: (T1 or None, T2), B = T2 + (T2 >> 4) is above full scale on chains 0 and 1
    config = [(None, 0xFFFF), (None, 0xF100), (0x8000, 0x8000), (0xB504, 0xB504)]
    for k, (thr1, thr2) in enumerate(config):
        if thr1 is not None:
            case.write(reg(k, CFR_THR1), thr1)
        case.write(reg(k, CFR_THR2), thr2)
        case.write(reg(k, CFR_CTRL), 0x02 if thr1 is None else 0x03)
        case.bounds.append((k, thr2))
    for k in range(CHAINS):
        case.read(reg(k, CFR_THR2), config[k][1])
    start = case.now + 4
    stop = case.cycles - DP_LAT - 30

    # Loud noise with full-scale corners, and isolated corner peaks on chains 2 and 3
    corners = [(32767, 32767), (-32768, -32768), (-32768, 32767), (32767, -32768)]
    case.noise([0, 1], start, stop, 46000)
    np.clip(case.tdata, -32768, 32767, out=case.tdata)
    for k in (0, 1):
        for beat in range(start + 3, stop, 5):
            case.put(k, 3 * beat + beat % 3, corners[beat % 4])
    case.noise([2, 3], start, stop, 6000)
    peaks = []
    for k in (2, 3):
        for index, beat in enumerate(range(start + 10, stop - 20, 36)):
            sample = 3 * beat + index % 3
            case.put(k, sample, corners[index % 4])
            peaks.append((k, sample, corners[index % 4]))

    case.skip_to(case.cycles - 30)
    for k in range(CHAINS):
        case.read(reg(k, CFR_DROP1))
        case.read(reg(k, CFR_DROP2), 0 if k < 2 else None)
        case.read(reg(k, CFR_RESID), 0 if k < 2 else None)

    def check(result):
        for k in (0, 1):
            x = case.stream(k).reshape(-1, LANES, 2)[start:stop]
            out = result["dac_data"][start + DP_LAT:stop + DP_LAT, k]
            require(np.array_equal(out, x), f"chain {k} is not passed through")
        for k, sample, value in peaks:
            thr1, thr2 = config[k]
            want = spec_isolated(spec_isolated(value, thr1, GAIN_UNITY, pulse[64]), thr2,
                                 GAIN_UNITY, pulse[64])
            beat, lane = divmod(sample, LANES)
            out = tuple(int(v) for v in result["dac_data"][beat + DP_LAT, k, lane])
            require(out == tuple(want), f"chain {k} peak {value}: model {out}, spec {want}")
    case.checks.append(check)
    return case.finish()


def enable_toggle():
    """Stage enables toggled at the APB rate in dense peaks, each block on its own value."""
    case = Case(1700, 39)
    load_cfr_pulse(case)
    for k in range(CHAINS):
        case.write(reg(k, CFR_THR1), 9000)
        case.write(reg(k, CFR_THR2), 8000)
    start = case.now + 4
    stop = case.cycles - DP_LAT - 20
    case.noise(range(CHAINS), start, stop, 5000)
    for k in range(CHAINS):
        for beat in range(start + 2, stop, 3 + k):
            angle = case.rng.uniform(0, 2 * np.pi)
            amplitude = case.rng.uniform(11000, 20000)
            case.put(k, 3 * beat + (beat + k) % 3, (round(amplitude * np.cos(angle)),
                                                    round(amplitude * np.sin(angle))))

    # Chain k toggles with its own pattern, the writes of the four chains interleaved
    patterns = [(1, 0), (2, 0), (3, 1, 2, 0), (3, 0, 1, 3, 2)]
    case.skip_to(start + 20)
    step = 0
    while case.now < stop - 200:
        for k in range(CHAINS):
            case.write(reg(k, CFR_CTRL), patterns[k][step % len(patterns[k])])
        step += 1
        if step % 16 == 0:
            case.skip_to(case.now + 41)

    case.skip_to(case.cycles - 30)
    for k in range(CHAINS):
        case.read(reg(k, CFR_DROP1))
        case.read(reg(k, CFR_DROP2))
        case.read(reg(k, CFR_RESID))
    return case.finish()


def bound_actuator():
    """Residual samples judged at the actuator input, not at its output, with tables in use."""
    case = Case(1300, 40)
    # Chain 0 halves a plateau above the bound, chain 1 lifts one below it by 1.5
    gains = [(8192, 0), (24576, 0)]
    for k in (0, 1):
        for t in range(8):
            for entry in range(21):
                if entry == 0:
                    case.write(TBL_ADDR, k << 12 | t << 6)
                gain = word(gains[k] if t == 0 else (0, 0))
                if gain != case.tbl_gain:
                    case.write(TBL_GAIN, gain)
                    case.tbl_gain = gain
                case.write(TBL_SLOPE, 0)
    points = [commit(case, k, 0, ahead=3)[1] for k in (0, 1)]
    case.skip_to(max(points) + 5)
    for k in (0, 1):
        case.write(reg(k, ACT_CTRL), 0)
        case.write(reg(k, CFR_THR2), 16000)
    case.write(IRQ_ENABLE, 0x0333)

    # The first plateau sample qualifies, so stage 2 is enabled after its block has passed the
    # search, while the residual check still covers the whole plateau
    start = case.now + 4
    last = case.cycles - DP_LAT - 40
    for k, level in ((0, 18000), (1, 15000)):
        case.tdata[start:last, k, :, 0] = level
        case.tvalid[start:last, k] = True
    enable = case.write(reg(0, CFR_CTRL), 0x02, at=start + 80)
    case.write(reg(1, CFR_CTRL), 0x02)
    require(enable - 136 < start, "residual check starts inside the plateau")

    # A pulse write for a chain with CFR off is taken while other chains have it on
    case.write(PULSE_ADDR, 3 << 12 | 17)
    case.write(PULSE_DATA, 0x00050006)
    case.write(PULSE_ADDR, 3 << 12 | 17)
    case.read(PULSE_DATA, 0x00050006)

    counted = 3 * (last - start)

    case.skip_to(case.cycles - 30)
    case.read(reg(0, CFR_RESID), counted)
    case.read(reg(0, CFR_DROP2), counted)
    case.read(reg(1, CFR_RESID), 0)
    case.read(reg(1, CFR_DROP2), 0)
    case.read(IRQ_STATUS, 0x0110, mask=0x0333)

    def check(result):
        for k, level in ((0, 9000), (1, 22500)):
            out = result["dac_data"][start + DP_LAT + 5:last + DP_LAT, k]
            require((out[..., 0] == level).all() and (out[..., 1] == 0).all(),
                    f"chain {k} output is not {level}")
    case.checks.append(check)
    return case.finish()


def settings_after_disable():
    """Threshold and gain written 40 cycles after a disable leave the last enabled block alone."""
    case = Case(1500, 41)
    pulse = load_cfr_pulse(case)
    old, new = (10000, GAIN_UNITY), (14000, 12000)
    for k in range(CHAINS):
        case.write(reg(k, CFR_THR1 if k < 2 else CFR_THR2), old[0])
    case.tvalid[case.now:case.cycles - DP_LAT, :] = True
    peaks = []

    def peak(chain, beat, lane, settings):
        angle = 0.7 * len(peaks) + 0.2
        value = (round(21000 * np.cos(angle)), round(21000 * np.sin(angle)))
        case.put(chain, 3 * beat + lane, value)
        peaks.append((chain, 3 * beat + lane, value, settings))

    # Stage 1 on chains 0 and 1, disabled at D and D + 2, last enabled blocks at D - 1 and D + 1
    E = case.now + (case.now & 1) + 2
    D = E + 41
    F = D + 11
    G = F + 101
    case.write(reg(0, CFR_CTRL), 1, at=E)
    case.write(reg(1, CFR_CTRL), 1, at=E + 2)
    case.write(reg(0, CFR_CTRL), 0, at=D)
    case.write(reg(1, CFR_CTRL), 0, at=D + 2)
    peak(0, D - 1, 2, old)
    peak(1, D + 1, 0, old)
    peak(0, E + 10, 1, old)

    # Stage 2 on chains 2 and 3, disabled at G and G + 2, last enabled blocks at G - 69 and G - 67
    case.write(reg(2, CFR_CTRL), 2, at=F)
    case.write(reg(3, CFR_CTRL), 2, at=F + 2)
    peak(2, G - 69, 2, old)
    peak(3, G - 67, 1, old)

    # Settings written exactly 40 cycles after each disable
    case.write(reg(0, CFR_THR1), new[0], at=D + 40)
    case.write(reg(1, CFR_GAIN1), new[1], at=D + 42)
    case.write(reg(0, CFR_GAIN1), new[1], at=D + 44)
    case.write(reg(1, CFR_THR1), new[0], at=D + 46)
    case.write(reg(2, CFR_CTRL), 0, at=G)
    case.write(reg(3, CFR_CTRL), 0, at=G + 2)
    case.write(reg(2, CFR_THR2), new[0], at=G + 40)
    case.write(reg(2, CFR_GAIN2), new[1])
    case.write(reg(3, CFR_GAIN2), new[1], at=G + 44)
    case.write(reg(3, CFR_THR2), new[0])

    # The new settings from the next enable
    again = case.now + (case.now & 1) + 4
    for k in range(CHAINS):
        case.write(reg(k, CFR_CTRL), 1 if k < 2 else 2, at=again + 2 * k)
    for k in range(CHAINS):
        peak(k, again + 12 + 6 * k, k % 3, new)

    # Half a cancellation leaves the new stage 2 peaks above the bound, as residual samples
    case.skip_to(case.cycles - 30)
    for k in range(CHAINS):
        case.read(reg(k, CFR_DROP1), 0)
        case.read(reg(k, CFR_DROP2), 0 if k < 2 else 1)
        case.read(reg(k, CFR_RESID), 0 if k < 2 else 1)

    def check(result):
        for chain, sample, value, (T, g) in peaks:
            beat, lane = divmod(sample, LANES)
            out = tuple(int(v) for v in result["dac_data"][beat + DP_LAT, chain, lane])
            want = spec_isolated(value, T, g, pulse[64])
            require(out == tuple(want), f"chain {chain} peak at beat {beat}: model {out}, "
                    f"spec {want}")
    case.checks.append(check)
    return case.finish()


def taps_in_flight():
    """Taps and shift written just after bypass is set, with unbypassed beats in the actuator."""
    case = Case(1300, 42)
    case.noise(range(CHAINS), 0, case.cycles, 7000)
    tables = [smooth_tables(case.rng) for _ in range(CHAINS)]
    first_bank(case, tables)

    # Rewriting the same shift in bypass keeps the banks loaded
    case.write(reg(3, ACT_CTRL), 0x01)
    case.read(reg(3, ACT_STATUS), 0b1001)
    bypass = [[(case.write(reg(k, ACT_CTRL), 0) + 1, False)] for k in range(CHAINS)]
    case.skip_to(case.now + 30)

    # chain: (register, value, cycles after the bypass write)
    changes = [(ACT_TAPS, 0x369CFA50, 2), (ACT_CTRL, 0x11, 2), (ACT_TAPS, 0x76543211, 2),
               (ACT_CTRL, 0x71, 4)]
    for k, (offset, value, after) in enumerate(changes):
        case.skip_to(case.now + 20)
        C = case.write(reg(k, ACT_CTRL), 1)
        bypass[k].append((C + 1, True))
        case.write(reg(k, offset), value, at=C + after)
    case.skip_to(case.cycles - 20)
    for k in range(CHAINS):
        case.read(reg(k, ACT_STATUS), 0b0001)

    def check(result):
        for k in range(CHAINS):
            z = actuator_reference(case, k, 0x76543210, [(0, tables[k])], bypass[k])
            require_output(result, case, k, z)
    case.checks.append(check)
    return case.finish()


def pulse_alloc_write():
    """A pulse write in the allocation cycle to one of the first taps, which the generator plays."""
    case = Case(2000, 43)
    pulse = load_cfr_pulse(case)
    T, amplitude = 8000, (15000, 12000)
    for k in range(CHAINS):
        case.write(reg(k, CFR_THR1), T)
        case.write(reg(k, CFR_THR2), T)
    case.tvalid[case.now:case.cycles - DP_LAT, :] = True

    # chain: (stage, tap written in the allocation cycle, its new value)
    probes = [(1, 0, (30000, -20000)), (1, 2, (-25000, 9000)), (2, 1, (12000, 31000)),
              (2, 3, (-30000, -30000))]
    landed = []
    for k, (stage, tap, value) in enumerate(probes):
        lead = 68 if stage == 2 else 0
        case.skip_to(case.now + 20)
        enable = case.now + (case.now & 1) + 2 * lead
        peak_beat = enable - lead
        case.put(k, 3 * peak_beat + 1, amplitude)
        case.write(reg(k, CFR_CTRL), stage, at=enable)
        case.write(reg(k, CFR_CTRL), 0, at=enable + 4)
        alloc = peak_beat + (DROP1_EVENT if stage == 1 else DROP2_EVENT)
        case.write(PULSE_ADDR, k << 12 | tap, at=alloc - 2)
        case.write(PULSE_DATA, word(value), at=alloc)
        landed.append((k, 3 * peak_beat + 1 - 64 + tap, tap, value))
    case.skip_to(case.now + 20)
    for k, (_, tap, value) in enumerate(probes):
        case.write(PULSE_ADDR, k << 12 | tap)
        case.read(PULSE_DATA, word(value))

    def check(result):
        aI, aQ = spec_alpha(amplitude[0], amplitude[1], T, GAIN_UNITY)
        for k, sample, tap, value in landed:
            want = []
            for h in (value, pulse[tap]):
                sI = aI * int(h[0]) - aQ * int(h[1])
                sQ = aI * int(h[1]) + aQ * int(h[0])
                want.append(((-sI + (1 << 14)) >> 15, (-sQ + (1 << 14)) >> 15))
            require(want[0] != want[1], f"chain {k}: new tap {tap} would not show")
            beat, lane = divmod(sample, LANES)
            out = tuple(int(v) for v in result["dac_data"][beat + DP_LAT, k, lane])
            require(out == want[0], f"chain {k} tap {tap}: model {out}, spec {want[0]}")
    case.checks.append(check)
    return case.finish()



# Window changes and qualification at the enable edges

def polar(amplitude, angle):
    return round(amplitude * np.cos(angle)), round(amplitude * np.sin(angle))


def spec_stage_drops(x, T, windows, enabled):
    """Drops of one stage searching x, with the window and enable of every block."""
    p = x[:, 0] * x[:, 0] + x[:, 1] * x[:, 1]
    n = len(p)
    at = lambda i: int(p[i]) if 0 <= i < n else 0
    free_from = [0] * 6
    drops = 0
    for j in range(n // 6):
        if not enabled[j]:
            continue
        W = windows[j]
        count = sum(1 for i in range(6 * j, 6 * j + 6)
                    if at(i) > T * T and all(at(i) > at(i - k) for k in range(1, W + 1))
                    and all(at(i) >= at(i + k) for k in range(1, W + 1)))
        if not count:
            continue
        gen = next((g for g in range(6) if free_from[g] <= j), None)
        if gen is None:
            drops += count
        else:
            free_from[gen] = j + 26
            drops += count - 1
    return drops


def read_counters(case, quiet=range(CHAINS)):
    """Drop and residual counters of every chain at the end, no stage 1 drops on quiet chains."""
    case.skip_to(case.cycles - 30)
    for k in range(CHAINS):
        case.read(reg(k, CFR_DROP1), 0 if k in quiet else None)
        case.read(reg(k, CFR_DROP2))
        case.read(reg(k, CFR_RESID))


def check_edge_peaks(case, peaks, T, pulse):
    """Peaks cancelled where they landed and kept elsewhere, no stage 2 drops on chains 2 and 3.

    Needs the counters read by read_counters.
    """
    def check(result):
        for chain, sample, value, landed in peaks:
            beat, lane = divmod(sample, LANES)
            out = tuple(int(v) for v in result["dac_data"][beat + DP_LAT, chain, lane])
            want = spec_isolated(value, T, GAIN_UNITY, pulse[64]) if landed else value
            require(out == tuple(want), f"chain {chain} peak at beat {beat} lane {lane}: "
                    f"model {out}, spec {tuple(want)}")
        end = case.cycles - 30
        for k in (2, 3):
            drop2 = apb_value(result, case, end + 6 * k + 2, reg(k, CFR_DROP2))
            resid = apb_value(result, case, end + 6 * k + 4, reg(k, CFR_RESID))
            require(drop2 == resid, f"chain {k} stage 2 drops {drop2 - resid}, spec 0")
    case.checks.append(check)


def window_after_disable():
    """Window changed two cycles after both stages are disabled, both on again two cycles later."""
    case = Case(1700, 44)
    load_cfr_pulse(case)
    T1, T2 = 20000, 10000
    big, small = 25000, 15000

    # chain: old window, new window, every generator of both stages busy at the change
    config = [(1, 4, False), (4, 1, False), (2, 3, True), (3, 2, True)]
    for k, (old, _, _) in enumerate(config):
        case.write(reg(k, CFR_THR1), T1)
        case.write(reg(k, CFR_THR2), T2)
        case.write(reg(k, CFR_CTRL), (old - 1) << 4)

    # Enabling with another window in the same write is refused
    case.write(reg(0, CFR_CTRL), 0x33, err=True)
    case.read(reg(0, CFR_CTRL), 0x00)
    start = case.now + 2
    enables = [case.write(reg(k, CFR_CTRL), (old - 1) << 4 | 3)
               for k, (old, _, _) in enumerate(config)]
    case.noise(range(CHAINS), start, case.cycles - DP_LAT - 20, 2500)

    disables = []
    pairs = []
    D0 = case.now + 110
    for k, (old, new, busy) in enumerate(config):
        D = D0 + 9 * k
        disables.append(D)
        case.write(reg(k, CFR_CTRL), (old - 1) << 4, at=D)
        case.write(reg(k, CFR_CTRL), (new - 1) << 4, at=D + 2)
        case.write(reg(k, CFR_CTRL), (new - 1) << 4 | 3, at=D + 4)
        case.read(reg(k, CFR_CTRL), (new - 1) << 4 | 3, at=D + 6)
        gap = max(old, new)

        # Last enabled blocks (every generator taken on two chains), a peak in the disabled
        # blocks and a pair that the two windows qualify differently
        for amplitude, last, first in ((big, (D - 1) // 2, (D + 5) // 2),
                                       (small, (D - 69) // 2, (D - 63) // 2)):
            for i in range(6 if busy else 1):
                scale = 1 + 0.015 * i
                case.put(k, 6 * (last - i) + 5, polar(amplitude * scale, 0.9 * i + k))
            case.put(k, 6 * (first - 1) + 1, polar(amplitude, 2.0 + k))
            later = (D + 5) // 2 + (40 if amplitude == big else 60)
            for block in (first, later):
                sample = 6 * block + 4
                case.put(k, sample, polar(amplitude * 0.97, 0.4 * block))
                case.put(k, sample + gap, polar(amplitude * 1.05, 0.4 * block + 1.3))
                pairs.append((k, sample, gap, old, new))
    require(case.now + 140 < case.cycles - DP_LAT - 40, "window changes do not fit")

    case.skip_to(case.cycles - 40)
    for k in range(CHAINS):
        for offset in (CFR_DROP1, CFR_DROP2, CFR_RESID):
            case.read(reg(k, offset))

    def check(result):
        for k, sample, gap, old, new in pairs:
            x = case.stream(k)
            p = x[:, 0] * x[:, 0] + x[:, 1] * x[:, 1]
            seen = [spec_qualified(p[sample - 8:sample + 9], 1, W)[8] for W in (old, new)]
            require(seen[0] != seen[1], f"chain {k}: both windows treat the pair at {sample} alike")
        end = case.cycles - 40
        for k, (old, new, _) in enumerate(config):
            x = case.stream(k)
            blocks = len(x) // 6
            first_beat = 2 * np.arange(blocks)
            D = disables[k]
            enabled = ((first_beat >= enables[k]) & (first_beat < D)) | (first_beat >= D + 4)
            windows = np.where(first_beat < D, old, new)
            want = spec_stage_drops(x, T1, windows, enabled)
            got = apb_value(result, case, end + 6 * k, reg(k, CFR_DROP1))
            require(got == want, f"chain {k} CFR_DROP1 model {got}, spec {want}")
        require(apb_value(result, case, end + 12, reg(2, CFR_DROP1)) > 0,
                "chain 2 drops no stage 1 peak while its generators are busy")
    case.checks.append(check)
    return case.finish()


def window_in_search():
    """Window changed two cycles after the disable, before the last enabled block leaves the search.

    The last enabled block holds a peak with a larger sample two or four samples after it,
    in the first disabled block, so windows 1 and 4 qualify it differently. We expect
    the window the block was enabled with.
    """
    case = Case(2000, 45)
    pulse = load_cfr_pulse(case)
    T = 10000

    # chain: stage, window before the first change, window after it
    config = [(1, 1, 4), (1, 4, 1), (2, 1, 4), (2, 4, 1)]
    for k, (stage, first, _) in enumerate(config):
        case.write(reg(k, CFR_THR1 if stage == 1 else CFR_THR2), T)
        case.write(reg(k, CFR_CTRL), (first - 1) << 4)
        case.write(reg(k, CFR_CTRL), (first - 1) << 4 | stage)
    start = case.now + 2
    case.noise(range(CHAINS), start, case.cycles - DP_LAT - 20, 2000)

    # Disables at even and odd cycles, the other parity and direction in the second round
    peaks = []
    base = start + 100
    for round_, gap in enumerate((4, 2)):
        for k, (stage, first, second) in enumerate(config):
            old, new = (first, second) if round_ == 0 else (second, first)
            D = base + 8 * k + ((k + round_) & 1)
            case.write(reg(k, CFR_CTRL), (old - 1) << 4, at=D)
            case.write(reg(k, CFR_CTRL), (new - 1) << 4, at=D + 2)
            case.write(reg(k, CFR_CTRL), (new - 1) << 4 | stage, at=D + 4)
            last = (D - 1) // 2 if stage == 1 else (D - 69) // 2
            sample = 6 * last + 5
            value = polar(14000, 0.8 * k + round_)
            case.put(k, sample, value)
            case.put(k, sample + gap, polar(15500, 0.8 * k + round_ + 2.0))
            peaks.append((k, sample, value, gap > old))
        base += 300
    require(case.now + 100 < case.cycles - DP_LAT - 40, "window changes do not fit")

    read_counters(case)
    check_edge_peaks(case, peaks, T, pulse)
    return case.finish()


# The most negative pulse tap pair, so six generators sum past 2^35
EXTREMES = [(-32768, -32768), (32767, 32767), (-32768, 32767), (32767, -32768),
            (-32768, 0), (0, -32768), (32767, 0), (0, 32767)]


def alpha_extremes():
    """Full-scale corners at threshold 0 and gain 0xFFFF, six generators summed past 2^35."""
    case = Case(1900, 46)
    flat = np.tile(np.array([(32767, -32768)], np.int64), (128, 1))
    spike = np.zeros((128, 2), np.int64)
    spike[64] = (-32768, -32768)

    # chain: CFR_CTRL, T1, T2, pulse
    config = [(0x31, 0, None, flat), (0x02, None, 0, flat[:, ::-1]), (0x13, 0, 0, flat),
              (0x21, 1, None, spike)]
    for k, (ctrl, thr1, thr2, pulse) in enumerate(config):
        load_pulse(case, k, pulse)
    for k, (ctrl, thr1, thr2, pulse) in enumerate(config):
        cfr_setup(case, k, ctrl, thr1, thr2, 0xFFFF, 0xFFFF)
        if ctrl & 2:
            case.bounds.append((k, thr2))
    start = case.now + 4
    stop = case.cycles - DP_LAT - 40
    case.tvalid[start:stop, :] = True

    # Groups of six peaks in consecutive blocks, one corner per group and then mixed
    first = start // 2 + 6
    groups = [[EXTREMES[g]] * 6 for g in range(len(EXTREMES))] + [EXTREMES[:6], EXTREMES[2:]]
    peaks = []
    for g, values in enumerate(groups):
        block = first + 28 * g
        for i, value in enumerate(values):
            for k in range(CHAINS):
                sample = 6 * (block + i) + (g + k) % 6
                case.put(k, sample, value)
                peaks.append((k, sample, value))
    require(2 * (first + 28 * len(groups)) < stop, "peak groups do not fit")

    read_counters(case, quiet=(0, 3))

    def check(result):
        aI, aQ = spec_alpha(-32768, -32768, 0, 0xFFFF)
        total = 6 * (aI * 32767 - aQ * -32768)
        require(abs(total) >= 1 << 35, f"six generators sum to {total}, below 2^35")
        for k, sample, value in peaks:
            if k != 3:
                continue
            beat, lane = divmod(sample, LANES)
            out = tuple(int(v) for v in result["dac_data"][beat + DP_LAT, k, lane])
            want = spec_isolated(value, 1, 0xFFFF, spike[64])
            require(out == tuple(want), f"chain 3 peak {value}: model {out}, spec {want}")
        for k in (0, 2):
            out = result["dac_data"][:, k].reshape(-1, 2)
            for rail in (32767, -32768):
                require((out[:, 0] == rail).sum() > 50, f"chain {k} I never saturates at {rail}")
    case.checks.append(check)
    return case.finish()


def qualify_edges():
    """Neighbours in a disabled block, at the edge of the window, decide the qualification.

    At an enable, the first sample of the first enabled block has a larger or equal
    sample W samples before it, so it never qualifies. At a disable, the last sample
    of the last enabled block has one W samples after it, and qualifies only on a tie.
    """
    case = Case(1900, 47)
    pulse = load_cfr_pulse(case)
    T = 10000

    # Chain k has window k + 1, stage 1 on chains 0 and 1 and stage 2 on chains 2 and 3
    stages = [1, 1, 2, 2]
    for k in range(CHAINS):
        case.write(reg(k, CFR_THR1 if stages[k] == 1 else CFR_THR2), T)
        case.write(reg(k, CFR_CTRL), k << 4)
    start = case.now + 2
    case.noise(range(CHAINS), start, case.cycles - DP_LAT - 20, 2000)

    writes = []
    peaks = []
    base = start + 90
    for round_, tie in enumerate((False, True)):
        for k in range(CHAINS):
            W, stage = k + 1, stages[k]
            lead = 0 if stage == 1 else 68
            E = base + 10 * k + ((k + round_) & 1)
            D = E + 41
            writes += [(E, k, k << 4 | stage), (D, k, k << 4)]
            angle = 0.6 * k + 1.7 * round_
            value = polar(14000, angle)
            other = (-value[1], value[0]) if tie else polar(15000, angle + 2.2)

            # First sample of the first enabled block, last of the last one
            enabled = (E - lead + 1) // 2
            case.put(k, 6 * enabled, value)
            case.put(k, 6 * enabled - W, other)
            peaks.append((k, 6 * enabled, value, False))
            last = (D - lead - 1) // 2
            case.put(k, 6 * last + 5, value)
            case.put(k, 6 * last + 5 + W, other)
            peaks.append((k, 6 * last + 5, value, tie))
        base += 260
    for cycle, k, value in sorted(writes):
        case.write(reg(k, CFR_CTRL), value, at=cycle)
    require(case.now + 100 < case.cycles - DP_LAT - 40, "enable edges do not fit")

    read_counters(case)
    check_edge_peaks(case, peaks, T, pulse)
    return case.finish()


def pulse_alloc_both():
    """Both stages allocate in one cycle after a disable, and a pulse write in that cycle."""
    case = Case(2100, 48)
    pulse = load_cfr_pulse(case)
    T1, T2 = 16000, 8000
    first, second = (17000, 6500), (-9000, 7000)
    for k in range(CHAINS):
        case.write(reg(k, CFR_THR1), T1)
        case.write(reg(k, CFR_THR2), T2)
    case.tvalid[case.now:case.cycles - DP_LAT, :] = True

    # chain: tap written, new value, written in the allocation cycle (else one cycle late)
    probes = [(0, (30000, -20000), True), (2, (-25000, 9000), True),
              (1, (12000, 31000), True), (3, (-30000, -30000), False)]
    landed = []
    for k, (tap, value, accepted) in enumerate(probes):
        case.skip_to(case.now + 20)
        E = case.write(reg(k, CFR_CTRL), 3)
        D = E + 80 + (k & 1)
        last1, last2 = (D - 1) // 2, (D - 69) // 2
        alloc = 2 * last1 + DROP1_EVENT
        require(alloc == 2 * last2 + DROP2_EVENT, "the stages allocate in different cycles")
        P1, P2 = 6 * last1 + k, 6 * last2 + 5 - k
        case.put(k, P1, first)
        case.put(k, P2, second)
        case.write(reg(k, CFR_CTRL), 0, at=D)
        case.write(PULSE_ADDR, k << 12 | tap, at=alloc - 2)
        case.write(PULSE_DATA, word(value), err=not accepted, at=alloc if accepted else alloc + 1)
        for sample, peak, T in ((P1, first, T1), (P2, second, T2)):
            landed.append((k, sample - 64 + tap, spec_alpha(*peak, T, GAIN_UNITY),
                           value if accepted else tuple(pulse[tap]), tuple(pulse[tap])))
    case.skip_to(case.now + 20)
    for k, (tap, value, accepted) in enumerate(probes):
        case.write(PULSE_ADDR, k << 12 | tap)
        case.read(PULSE_DATA, word(value if accepted else pulse[tap]))

    case.skip_to(case.cycles - 30)
    for k in range(CHAINS):
        case.read(reg(k, CFR_DROP1), 0)
        case.read(reg(k, CFR_DROP2), 0)

    def check(result):
        for k, sample, (aI, aQ), tap, old in landed:
            want = []
            for h in (tap, old, (0, 0)):
                sI = aI * int(h[0]) - aQ * int(h[1])
                sQ = aI * int(h[1]) + aQ * int(h[0])
                want.append(((-sI + (1 << 14)) >> 15, (-sQ + (1 << 14)) >> 15))
            require(want[0] != want[2], f"chain {k}: the tap at sample {sample} would not show")
            beat, lane = divmod(sample, LANES)
            out = tuple(int(v) for v in result["dac_data"][beat + DP_LAT, k, lane])
            require(out == want[0], f"chain {k} sample {sample}: model {out}, spec {want[0]}")
    case.checks.append(check)
    return case.finish()

CASES = [
    ("dir_swap_taps", swap_taps),
    ("dir_commit_edges", commit_edges),
    ("dir_gap_events", gap_events),
    ("dir_counter_collide", counter_collide),
    ("reset_cfr_first_beat", first_beat_cfr),
    ("dir_pulse_read_busy", pulse_read_busy),
    ("dir_bound_change", bound_change),
    ("dir_threshold_range", threshold_range),
    ("dir_enable_toggle", enable_toggle),
    ("dir_bound_actuator", bound_actuator),
    ("dir_settings_after_disable", settings_after_disable),
    ("dir_taps_in_flight", taps_in_flight),
    ("dir_pulse_alloc_write", pulse_alloc_write),
    ("dir_window_after_disable", window_after_disable),
    ("dir_window_in_search", window_in_search),
    ("dir_alpha_extremes", alpha_extremes),
    ("dir_qualify_edges", qualify_edges),
    ("dir_pulse_alloc_both", pulse_alloc_both),
]
