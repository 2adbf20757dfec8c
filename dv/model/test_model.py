"""Self-checks of the reference model against properties stated in the specification."""

import os
import sys
import time

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import sbd_model as sm  # noqa: E402
import sbd_waveform as wf  # noqa: E402

LAT = 148


class Seq:
    """APB commands two cycles apart."""

    def __init__(self, cycle=2):
        self.cycle = cycle
        self.cmds = []

    def w(self, addr, data, strb=0xF):
        self.cmds.append(("W", self.cycle, addr, data, strb))
        self.cycle += 2
        return len(self.cmds) - 1

    def r(self, addr):
        self.cmds.append(("R", self.cycle, addr))
        self.cycle += 2
        return len(self.cmds) - 1

    def add(self, cmds):
        for cmd in cmds:
            self.cmds.append((cmd[0], self.cycle) + tuple(cmd[2:]))
            self.cycle += 2

    def at(self, cycle):
        assert cycle >= self.cycle
        self.cycle = cycle


def ca(k, off):
    return sm.chain_addr(k, off)


def quiet(n):
    return np.ones((n, 4), bool), np.zeros((n, 4, 3, 2), np.int64)


def delayed(tvalid, tdata):
    """Input delayed by the datapath latency, zero where not accepted."""
    acc = tvalid.copy()
    acc[0] = False
    valid = np.zeros_like(acc)
    data = np.zeros_like(tdata)
    valid[LAT:] = acc[:-LAT]
    data[LAT:] = np.where(acc[:-LAT, :, None, None], tdata[:-LAT], 0)
    return valid, data


def load_and_commit(seq, chain, gains, slopes):
    seq.add(wf.table_cmds(chain, gains, slopes, 0))
    # the first beat that can take the commit, so it is not late
    seq.add(wf.commit_cmds(chain, seq.cycle + 3, 0, 0))
    seq.at(seq.cycle + 8)


def test_isolated_peak_lands_near_threshold():
    rng = np.random.default_rng(5)
    for stage in (1, 2):
        T = 11000 + 3000 * stage
        seq = Seq()
        seq.add(wf.pulse_cmds(1, wf.cfr_pulse(), 0))
        seq.w(ca(1, sm.REG_CFR_THR1 if stage == 1 else sm.REG_CFR_THR2), T)
        seq.w(ca(1, sm.REG_CFR_CTRL), stage)
        start = seq.cycle + 20
        n = start + 40 * 100 + 400
        tvalid, tdata = quiet(n)
        peaks = []
        for p in range(40):
            beat, lane = start + 100 * p, int(rng.integers(0, 3))
            mag = rng.uniform(T + 50, 32000)
            ang = rng.uniform(-np.pi, np.pi)
            tdata[beat, 1, lane] = np.round([mag * np.cos(ang), mag * np.sin(ang)])
            peaks.append((beat, lane))
        res = sm.SbdModel().run(tvalid, tdata, seq.cmds)
        assert all(not err for _, err in (a for a in res["apb"] if a))
        for beat, lane in peaks:
            y = res["dac_data"][beat + LAT, 1, lane]
            assert abs(np.hypot(*y) - T) <= 4, (stage, beat, y)


def test_bypass_is_exact_delay_with_reset():
    rng = np.random.default_rng(1)
    n = 3000
    tvalid = wf.random_valid(rng, n, mean_on=200, mean_off=30)
    tdata = wf.random_iq(rng, (n, 4, 3))
    tdata[::7] = rng.choice([-32768, 32767], (len(tdata[::7]), 4, 3, 2))
    rst, rst_len = 1700, 5
    res = sm.SbdModel().run(tvalid, tdata, [("RST", rst, rst_len)])

    after = rst + rst_len
    valid = np.zeros((n, 4), bool)
    data = np.zeros((n, 4, 3, 2), np.int64)
    v1, d1 = delayed(tvalid[:rst], tdata[:rst])
    v2, d2 = delayed(tvalid[after:], tdata[after:])
    valid[:rst], data[:rst] = v1, d1
    valid[after:], data[after:] = v2, d2
    assert res["dac_valid"].any()
    assert np.array_equal(res["dac_valid"], valid)
    assert np.array_equal(res["dac_data"], data)
    assert not res["irq"].any()


def test_identity_tables_give_z_equal_x():
    rng = np.random.default_rng(2)
    seq = Seq()
    for k in (0, 3):
        seq.w(ca(k, sm.REG_ACT_CTRL), 0x51)
        load_and_commit(seq, k, *wf.identity_tables())
        seq.w(ca(k, sm.REG_ACT_CTRL), 0x50)
    n = seq.cycle + 1500
    tvalid = rng.random((n, 4)) < 0.8
    tdata = wf.random_iq(rng, (n, 4, 3))
    tdata[seq.cycle:seq.cycle + 50] = -32768
    res = sm.SbdModel().run(tvalid, tdata, seq.cmds)
    assert all(not err for _, err in res["apb"])
    valid, data = delayed(tvalid, tdata)
    assert np.array_equal(res["dac_valid"], valid)
    assert np.array_equal(res["dac_data"], data)
    assert res["state"]["chains"][0]["act_ctrl"] == 0x50


def test_cfr_disabled_gives_y_equal_x():
    rng = np.random.default_rng(3)
    seq = Seq()
    seq.add(wf.pulse_cmds(2, wf.cfr_pulse(), 0))
    for k in range(4):
        seq.w(ca(k, sm.REG_CFR_THR1), 500)
        seq.w(ca(k, sm.REG_CFR_THR2), 500)
        seq.w(ca(k, sm.REG_CFR_CTRL), 0x30)
    n = seq.cycle + 800
    tvalid = rng.random((n, 4)) < 0.9
    tdata = wf.random_iq(rng, (n, 4, 3))
    reads = [seq.r(ca(2, off)) for off in (sm.REG_CFR_DROP1, sm.REG_CFR_DROP2, sm.REG_CFR_RESID)]
    res = sm.SbdModel().run(tvalid, tdata, seq.cmds)
    valid, data = delayed(tvalid, tdata)
    assert np.array_equal(res["dac_data"], data)
    assert [res["apb"][i] for i in reads] == [(0, False)] * 3


def test_drop_count_with_more_peaks_than_generators():
    seq = Seq()
    seq.add(wf.pulse_cmds(0, wf.cfr_pulse(), 0))
    seq.w(ca(0, sm.REG_CFR_THR1), 10000)
    seq.w(sm.REG_IRQ_ENABLE, 1 << sm.IRQ_CFR_DROP)
    seq.w(ca(0, sm.REG_CFR_CTRL), 1)
    start = seq.cycle + 10
    start += start % 2
    n = start + 400
    tvalid, tdata = quiet(n)
    # nine isolated peaks in consecutive blocks, then a block with two
    for j in range(9):
        tdata[start + 2 * j, 0, 0] = (20000, 0)
    tdata[start + 80, 0, 0] = (0, 18000)
    tdata[start + 81, 0, 2] = (-17000, 0)
    seq.at(start + 200)
    status = seq.r(sm.REG_IRQ_STATUS)
    drops = seq.r(ca(0, sm.REG_CFR_DROP1))
    seq.w(ca(0, sm.REG_CFR_DROP1), 0)
    after = seq.r(ca(0, sm.REG_CFR_DROP1))
    res = sm.SbdModel().run(tvalid, tdata, seq.cmds)
    assert res["apb"][drops] == (3 + 1, False)
    assert res["apb"][status] == (1 << sm.IRQ_CFR_DROP, False)
    assert res["apb"][after] == (0, False)
    assert res["irq"][start + 200]
    assert not res["irq"][:start].any()


def test_qualification_rules():
    T = 10000
    seq = Seq()
    seq.add(wf.pulse_cmds(0, wf.cfr_pulse(), 0))
    seq.w(ca(0, sm.REG_CFR_THR1), T)
    seq.w(ca(0, sm.REG_CFR_CTRL), 1)
    start = seq.cycle + 10
    start += start % 2
    gap = 2 * 30
    n = start + 6 * gap + 200
    tvalid, tdata = quiet(n)

    def block(at, samples):
        for s, iq in enumerate(samples):
            tdata[at + s // 3, 0, s % 3] = iq

    # two equal neighbours: only the earlier qualifies
    block(start, [(15000, 0), (0, 15000), 0, (12000, 0), 0, 0])
    # exactly on the threshold does not qualify
    block(start + gap, [(T, 0), 0, (T, 1), 0, (0, T + 1), 0])
    # a larger sample two away hides a smaller one only with W = 2
    block(start + 2 * gap, [(11000, 0), 0, (12000, 0), 0, 0, 0])
    seq.at(start + 3 * gap - 50)
    seq.w(ca(0, sm.REG_CFR_CTRL), 0)
    seq.at(seq.cycle + 40)
    seq.w(ca(0, sm.REG_CFR_CTRL), 0x10)
    seq.w(ca(0, sm.REG_CFR_CTRL), 0x11)
    late = (seq.cycle + 10) // 2 * 2
    block(late, [(11000, 0), 0, (12000, 0), 0, 0, 0])
    seq.at(late + 100)
    drops = seq.r(ca(0, sm.REG_CFR_DROP1))
    res = sm.SbdModel().run(tvalid, tdata, seq.cmds)
    assert res["apb"][drops] == (1 + 1 + 1 + 0, False)


def test_cfr_access_rules():
    seq = Seq()
    expect = {}

    def w(addr, data, err, strb=0xF):
        expect[seq.w(addr, data, strb)] = err

    def r(addr, value):
        expect[seq.r(addr)] = (value, False)

    base = 0x200
    w(base + sm.REG_CFR_CTRL, 1, False)
    w(base + sm.REG_CFR_THR1, 100, True)
    w(base + sm.REG_CFR_GAIN1, 100, True)
    w(base + sm.REG_CFR_THR2, 200, False)
    w(base + sm.REG_CFR_GAIN2, 300, False)
    w(base + sm.REG_CFR_CTRL, 0x11, True)
    w(base + sm.REG_CFR_CTRL, 0x02, False)
    w(base + sm.REG_CFR_THR1, 150, False)
    w(base + sm.REG_CFR_THR2, 250, True)
    w(base + sm.REG_CFR_CTRL, 0x00, False)
    w(base + sm.REG_CFR_CTRL, 0x20, False)
    w(base + sm.REG_CFR_CTRL, 0x23, False)
    w(base + sm.REG_CFR_CTRL, 0x13, True)
    w(base + sm.REG_CFR_CTRL, 0x10, True)
    r(base + sm.REG_CFR_CTRL, 0x23)
    r(base + sm.REG_CFR_THR1, 150)
    r(base + sm.REG_CFR_THR2, 200)
    r(base + sm.REG_CFR_GAIN1, sm.GAIN_UNITY)
    r(base + sm.REG_CFR_GAIN2, 300)

    # pulse RAM: refused while an enable bit is set, the tap still advances
    w(sm.REG_PULSE_ADDR, (1 << 12) | 5, False)
    w(sm.REG_PULSE_DATA, 0x1234, True)
    r(sm.REG_PULSE_ADDR, (1 << 12) | 6)
    w(base + sm.REG_CFR_CTRL, 0x20, False)
    w(sm.REG_PULSE_DATA, 0x00050004, False)
    w(sm.REG_PULSE_ADDR, (1 << 12) | 6, False)
    r(sm.REG_PULSE_DATA, 0x00050004)
    r(sm.REG_PULSE_ADDR, (1 << 12) | 7)

    # generic rules
    w(base + sm.REG_CFR_THR1, 7, True, strb=0x3)
    r(base + sm.REG_CFR_THR1, 150)
    w(sm.REG_ID, 0, True)
    w(ca(0, sm.REG_ACT_STATUS), 0, True)
    expect[seq.r(0x01C)] = (0, True)
    expect[seq.r(ca(0, 0x38))] = (0, True)
    expect[seq.r(0x500)] = (0, True)
    r(sm.REG_ID | 3, sm.BLOCK_ID)

    n = seq.cycle + 10
    res = sm.SbdModel().run(*quiet(n), seq.cmds)
    for index, want in expect.items():
        got = res["apb"][index]
        if isinstance(want, tuple):
            assert got == want, (seq.cmds[index], got)
        else:
            assert got[1] == want, seq.cmds[index]


def test_pulse_write_refused_while_generator_busy():
    seq = Seq()
    seq.add(wf.pulse_cmds(0, wf.cfr_pulse(), 0))
    seq.w(ca(0, sm.REG_CFR_THR1), 8000)
    seq.w(ca(0, sm.REG_CFR_CTRL), 1)
    block = (seq.cycle + 20) // 2
    n = 2 * block + 400
    tvalid, tdata = quiet(n)
    tdata[2 * block, 0, 1] = (12000, 0)
    seq.at(2 * block + 4)
    seq.w(ca(0, sm.REG_CFR_CTRL), 0)
    alloc = 2 * block + 37
    seq.w(sm.REG_PULSE_ADDR, 0)
    # busy in cycles alloc + 1 .. alloc + 51
    seq.at(alloc + 51)
    busy = seq.w(sm.REG_PULSE_DATA, 0)
    free = seq.w(sm.REG_PULSE_DATA, 0)
    res = sm.SbdModel().run(tvalid, tdata, seq.cmds)
    assert res["apb"][busy] == (None, True)
    assert res["apb"][free] == (None, False)


def test_actuator_access_rules_and_commit_timing():
    seq = Seq()
    expect = {}

    def w(addr, data, err):
        expect[seq.w(addr, data)] = err

    def r(addr, value):
        expect[seq.r(addr)] = (value, False)

    k = 1
    w(ca(k, sm.REG_ACT_TAPS), 0x76543210, False)
    w(ca(k, sm.REG_ACT_CTRL), 0x31, False)
    w(ca(k, sm.REG_ACT_CTRL), 0x30, True)
    w(ca(k, sm.REG_ACT_CTRL), 0x20, True)
    w(ca(k, sm.REG_ACT_CTRL), 0x21, False)
    r(ca(k, sm.REG_ACT_STATUS), 0)
    w(sm.REG_TBL_ADDR, (k << 12) | (7 << 6) | 63, False)
    w(sm.REG_TBL_GAIN, 0x11112222, False)
    w(sm.REG_TBL_SLOPE, 0x33334444, False)
    r(sm.REG_TBL_ADDR, k << 12)
    r(sm.REG_TBL_GAIN, 0x11112222)
    r(ca(k, sm.REG_ACT_STATUS), 0b1000)
    w(ca(k, sm.REG_ACT_CTRL), 0x20, True)
    w(ca(k, sm.REG_COMMIT), 3, True)

    # a commit point ahead: pending until n + 3, bank changes at n + 1
    point = seq.cycle + 40
    w(ca(k, sm.REG_COMMIT_BEAT), point, False)
    C = seq.cycle
    w(ca(k, sm.REG_COMMIT), 2, False)
    r(ca(k, sm.REG_ACT_STATUS), 0b1010)
    w(ca(k, sm.REG_COMMIT), 0, True)
    w(sm.REG_TBL_SLOPE, 0, True)
    r(sm.REG_TBL_ADDR, k << 12)
    seq.at(point + 1)
    r(ca(k, sm.REG_ACT_STATUS), 0b1010)
    r(ca(k, sm.REG_ACT_STATUS), 0b1011)
    r(ca(k, sm.REG_ACT_STATUS), 0b1001)
    w(ca(k, sm.REG_ACT_CTRL), 0x20, False)
    w(ca(k, sm.REG_ACT_TAPS), 0, True)
    w(ca(k, sm.REG_ACT_CTRL), 0x30, True)
    w(ca(k, sm.REG_ACT_CTRL), 0x31, True)
    w(ca(k, sm.REG_ACT_CTRL), 0x21, False)
    w(ca(k, sm.REG_ACT_CTRL), 0x31, False)
    r(ca(k, sm.REG_ACT_STATUS), 0b0001)
    assert C + 1 < point

    assert C + 1 < point

    # no beat is accepted, so the unwritten entries are never used
    n = seq.cycle + 10
    tvalid, tdata = quiet(n)
    res = sm.SbdModel().run(tvalid & False, tdata, seq.cmds)
    for index, want in expect.items():
        got = res["apb"][index]
        if isinstance(want, tuple):
            assert got == want, (seq.cmds[index], got)
        else:
            assert got[1] == want, seq.cmds[index]


def half_tables():
    gains, slopes = wf.identity_tables()
    gains[0, :, 0] = 8192
    return gains, slopes


def test_late_commit_swaps_at_next_beat():
    rng = np.random.default_rng(4)
    k = 2
    seq = Seq()
    load_and_commit(seq, k, *wf.identity_tables())
    seq.w(ca(k, sm.REG_ACT_CTRL), 0)
    seq.add(wf.table_cmds(k, *half_tables(), 0))
    seq.w(sm.REG_IRQ_ENABLE, 1 << (sm.IRQ_LATE_COMMIT + k))
    seq.w(ca(k, sm.REG_COMMIT_BEAT), seq.cycle - 500)
    seq.at(seq.cycle + 300)
    C = seq.cycle
    seq.w(ca(k, sm.REG_COMMIT), 1)
    n = C + 400
    tvalid = np.ones((n, 4), bool)
    tdata = wf.random_iq(rng, (n, 4, 3), 20000)
    res = sm.SbdModel().run(tvalid, tdata, seq.cmds)

    # the beat named C + 1 entered in cycle C + 1 - 137 and leaves in C + 12
    first = C + 1 - sm.ACT_NAME_OFS + LAT
    out = res["dac_data"][:, k]
    x = tdata[:, k]
    assert np.array_equal(out[first - 20:first], x[first - 20 - LAT:first - LAT])
    half = (x[first - LAT:first - LAT + 20] * 8192 + 8192) >> 14
    assert np.array_equal(out[first:first + 20], half)
    assert not res["irq"][:C + 1].any() and res["irq"][C + 3:].all()


def test_commit_point_splits_a_beat():
    rng = np.random.default_rng(6)
    k = 0
    seq = Seq()
    load_and_commit(seq, k, *wf.identity_tables())
    seq.w(ca(k, sm.REG_ACT_CTRL), 0)
    seq.add(wf.table_cmds(k, *half_tables(), 0))
    point = seq.cycle + 100
    seq.add(wf.commit_cmds(k, point, 2, 0))
    n = point + 200
    tvalid = np.ones((n, 4), bool)
    tdata = wf.random_iq(rng, (n, 4, 3), 20000)
    res = sm.SbdModel().run(tvalid, tdata, seq.cmds)
    c = point - sm.ACT_NAME_OFS
    out = res["dac_data"][c + LAT, k]
    assert np.array_equal(out[:2], tdata[c, k, :2])
    assert np.array_equal(out[2], (tdata[c, k, 2] * 8192 + 8192) >> 14)
    assert np.array_equal(res["dac_data"][c + LAT - 1, k], tdata[c - 1, k])


def test_reset_keeps_rams_and_clears_state():
    seq = Seq()
    seq.add(wf.pulse_cmds(3, wf.cfr_pulse(), 0))
    load_and_commit(seq, 3, *wf.identity_tables())
    seq.w(ca(3, sm.REG_ACT_CTRL), 0)
    seq.w(ca(3, sm.REG_CFR_THR1), 9000)
    seq.w(ca(3, sm.REG_CFR_CTRL), 1)
    rst = seq.cycle + 200
    cmds = seq.cmds + [("RST", rst, 3)]

    after = rst + 3
    seq2 = Seq(after + 1)
    status = seq2.r(ca(3, sm.REG_ACT_STATUS))
    count = seq2.r(sm.REG_BEAT_COUNT)
    refused = seq2.w(ca(3, sm.REG_ACT_CTRL), 0)
    seq2.w(ca(3, sm.REG_CFR_THR1), 9000)
    seq2.w(ca(3, sm.REG_CFR_CTRL), 1)
    peak = seq2.cycle + 10
    n = peak + 300
    cmds += seq2.cmds
    offset = len(seq.cmds) + 1

    tvalid, tdata = quiet(n)
    tdata[peak, 3, 0] = (0, -20000)
    res = sm.SbdModel().run(tvalid, tdata, cmds)
    assert res["apb"][offset + status] == (0, False)
    assert res["apb"][offset + count] == (2, False)
    assert res["apb"][offset + refused] == (None, True)
    assert abs(np.hypot(*res["dac_data"][peak + LAT, 3, 0]) - 9000) <= 4
    assert not res["dac_valid"][rst:after + LAT + 1].any()


def test_unwritten_table_entry_is_an_error():
    seq = Seq()
    gains, slopes = wf.identity_tables()
    seq.add(wf.table_cmds(0, gains, slopes, 0, tables=range(7)))
    seq.add(wf.commit_cmds(0, 0, 0, 0))
    seq.at(seq.cycle + 8)
    seq.w(ca(0, sm.REG_ACT_CTRL), 0)
    with pytest.raises(sm.ModelError):
        sm.SbdModel().run(*quiet(seq.cycle + 300), seq.cmds)


def test_saturation_sets_act_sat():
    seq = Seq()
    gains, slopes = wf.identity_tables()
    gains[0, :, 0] = 32767
    load_and_commit(seq, 1, gains, slopes)
    seq.w(ca(1, sm.REG_ACT_CTRL), 0)
    seq.w(sm.REG_IRQ_ENABLE, 0xFFFF)
    beat = seq.cycle + 20
    n = beat + 300
    tvalid, tdata = quiet(n)
    tdata[beat, 1, 1] = (20000, -3)
    res = sm.SbdModel().run(tvalid, tdata, seq.cmds)
    assert np.array_equal(res["dac_data"][beat + LAT, 1, 1], [32767, -6])
    assert not res["irq"][:beat + LAT].any()
    assert res["irq"][beat + LAT + 2:].all()
    assert res["state"]["irq_status"] == 1 << (sm.IRQ_ACT_SAT + 1)


def test_speed_of_a_long_run():
    rng = np.random.default_rng(7)
    n = 20000
    iq = wf.random_iq(rng, (n, 4, 3), 12000)
    seq = Seq()
    for k in range(4):
        seq.add(wf.pulse_cmds(k, wf.cfr_pulse(), 0))
    for k in range(4):
        seq.w(ca(k, sm.REG_CFR_THR1), 10000)
        seq.w(ca(k, sm.REG_CFR_THR2), 10000)
        seq.w(ca(k, sm.REG_CFR_CTRL), 3)
    t0 = time.time()
    res = sm.SbdModel().run(np.ones((n, 4), bool), iq, seq.cmds)
    assert time.time() - t0 < 20
    assert res["state"]["chains"][3]["allocs"][0] > 1000


def test_vector_arithmetic_matches_scalar_formulas():
    rng = np.random.default_rng(11)

    def s16(v):
        return max(-32768, min(32767, v))

    # actuator with random taps, shifts, tables and a bank change
    n = 240
    x = [tuple(v) for v in rng.integers(-32768, 32768, (n, 2)).tolist()]
    shift = np.repeat(rng.integers(0, 8, n // 3), 3)
    taps = np.repeat(rng.integers(0, 2 ** 32, n // 3), 3)
    banks = [(rng.integers(-32768, 32768, (8, 64, 2)), rng.integers(-32768, 32768, (8, 64, 2)),
              np.ones((8, 64), bool)) for _ in range(2)]
    bank_id = (np.arange(n) >= 100).astype(int)
    z, sat = sm.actuator(np.array(x), shift, taps, bank_id, banks, np.ones(n, bool))
    for k in range(n):
        G, D, _ = banks[bank_id[k]]
        A = [[0, 0] for _ in range(4)]
        for t in range(8):
            field = (int(taps[k]) >> (4 * t)) & 15
            m, src = field & 3, k - (field >> 2)
            i = f = 0
            if src >= 0:
                v = (x[src][0] ** 2 + x[src][1] ** 2) << int(shift[src])
                i, f = (63, 1023) if v >= 2 ** 30 else (v >> 24, (v >> 14) & 1023)
            for c in range(2):
                A[m][c] += (int(G[t, i, c]) * 1024 + f * int(D[t, i, c]) + 512) >> 10
        A = [[max(-2 ** 17, min(2 ** 17 - 1, a)) for a in pair] for pair in A]
        acc = [0, 0]
        for m in range(4):
            xi, xq = x[k - m] if k >= m else (0, 0)
            acc[0] += A[m][0] * xi - A[m][1] * xq
            acc[1] += A[m][0] * xq + A[m][1] * xi
        raw = [(a + 8192) >> 14 for a in acc]
        assert tuple(z[k]) == (s16(raw[0]), s16(raw[1])), k
        assert sat[k] == (raw != [s16(raw[0]), s16(raw[1])])

    # one CFR stage with random enables, gains and windows
    S = 600
    x = rng.integers(-7000, 7000, (S, 2))
    x[rng.integers(0, S, 40)] = rng.integers(-25000, 25000, (40, 2))
    nblk = S // 6
    en = rng.random(nblk) < 0.8
    thr = np.full(nblk, 9000)
    gain = rng.integers(10000, 30000, nblk)
    win = rng.integers(1, 5, nblk)
    h = rng.integers(-32768, 32768, (128, 2))
    y, drops, allocs = sm.cfr_stage(x, en, thr, gain, win, h)
    p = [int(a) ** 2 + int(b) ** 2 for a, b in x] + [0] * 4 + [0] * 4

    free, expect = [0] * 6, []
    for j in np.nonzero(en)[0]:
        W = win[j]
        qual = [i for i in range(6 * j, 6 * j + 6)
                if p[i] > thr[j] ** 2 and all(p[i] > p[i - k] for k in range(1, W + 1))
                and all(p[i] >= p[i + k] for k in range(1, W + 1))]
        if not qual:
            continue
        best = max(qual, key=lambda i: (p[i], -i))
        gen = next((g for g in range(6) if free[g] <= j), None)
        assert drops[j] == len(qual) - (gen is not None)
        if gen is not None:
            free[gen] = j + 26
            alpha = sm.cordic_alpha(*x[best], thr[j], gain[j])
            expect.append((j, gen, best - 6 * j, int(alpha[0]), int(alpha[1])))
    assert expect == allocs and len(allocs) > 5
    for n_ in range(S):
        s = [0, 0]
        for j, _, off, aI, aQ in allocs:
            k = n_ - 6 * j - off + 64
            if 0 <= k < 128:
                s[0] += aI * int(h[k][0]) - aQ * int(h[k][1])
                s[1] += aI * int(h[k][1]) + aQ * int(h[k][0])
        want = [s16((int(x[n_][c]) * 32768 - s[c] + 16384) >> 15) for c in range(2)]
        assert list(y[n_]) == want, n_


def test_ofdm_level_and_band():
    iq = wf.ofdm_2x100(60000, rms=0.2, seed=2)
    wave = iq[:, 0] + 1j * iq[:, 1]
    assert abs(np.sqrt(np.mean(np.abs(wave) ** 2)) / 32768 - 0.2) < 0.005
    spectrum = np.abs(np.fft.fftshift(np.fft.fft(wave))) ** 2
    freq = np.fft.fftshift(np.fft.fftfreq(len(wave), 1 / wf.FS))
    outside = spectrum[np.abs(freq) > 105e6].sum() / spectrum.sum()
    assert outside < 1e-3
    assert np.array_equal(iq, wf.ofdm_2x100(60000, rms=0.2, seed=2))


def test_threshold_write_during_search_is_refused_by_the_model():
    def case(wait):
        seq = Seq()
        seq.add(wf.pulse_cmds(0, wf.cfr_pulse(), 0))
        seq.w(ca(0, sm.REG_CFR_CTRL), 1)
        peak = seq.cycle + 10
        seq.at(peak + 2)
        seq.w(ca(0, sm.REG_CFR_CTRL), 0)
        seq.at(seq.cycle + wait)
        seq.w(ca(0, sm.REG_CFR_THR1), 9000)
        tvalid, tdata = quiet(peak + 300)
        tdata[peak, 0, 0] = (12000, 0)
        return sm.SbdModel().run(tvalid, tdata, seq.cmds)

    with pytest.raises(sm.ModelError):
        case(0)
    assert case(36)["dac_data"][:, 0].any()


def test_window_change_after_disable_keeps_the_entry_window():
    def case(window_write):
        seq = Seq()
        seq.add(wf.pulse_cmds(0, wf.cfr_pulse(), 0))
        seq.w(ca(0, sm.REG_CFR_THR1), 10000)
        seq.w(ca(0, sm.REG_CFR_CTRL), 1)
        disable = seq.cycle + 20
        disable += disable % 2
        seq.at(disable)
        seq.w(ca(0, sm.REG_CFR_CTRL), 0)
        if window_write:
            seq.w(ca(0, sm.REG_CFR_CTRL), 0x30)
        tvalid, tdata = quiet(disable + 300)
        # last sample of the last enabled block, a larger one four samples on
        tdata[disable - 1, 0, 2] = (14000, 0)
        tdata[disable + 1, 0, 0] = (0, 15500)
        return sm.SbdModel().run(tvalid, tdata, seq.cmds)["dac_data"], disable

    (kept, disable), (changed, _) = case(False), case(True)
    assert tuple(kept[disable - 1 + LAT, 0, 2]) != (14000, 0)
    assert np.array_equal(kept, changed)


def mem_reads(init_reset, reset, access, memory_before):
    """Answers of a MEM_DATA read with its access phase in cycle access after a reset,
    and of the MEM_ADDR read two cycles later. With reset None the reset is the
    power-on one, of init_reset cycles."""
    seq = Seq()
    seq.w(sm.REG_MEM_ADDR, memory_before << 16 | 5)
    seq.w(sm.REG_MEM_DATA, 0)
    cmds = list(seq.cmds) if reset else []
    start = seq.cycle + 1 if reset else 0
    if reset:
        cmds.append(("RST", start, reset))
        start += reset
    cmds.append(("R", start + access, sm.REG_MEM_DATA))
    cmds.append(("R", start + access + 2, sm.REG_MEM_ADDR))
    res = sm.SbdModel().run(*quiet(start + access + 10), cmds, init_reset)
    return res["apb"][-2], res["apb"][-1]


@pytest.mark.parametrize("reset", [None, 1, 2, 3])
def test_mem_read_refused_around_reset(reset):
    for memory in sm.MEM_IDLE_READ:
        for init_reset in (1, 2, 3):
            for access in (0, 1):
                assert mem_reads(init_reset, reset, access, memory) == ((0, True), (0, False))
            assert mem_reads(init_reset, reset, 2, memory) == ((None, False), (1, False))


def test_mem_read_of_coefficients_in_one_cycle_reset_is_an_error():
    with pytest.raises(sm.ModelError):
        mem_reads(3, 1, 0, sm.MEM_COEF)
    assert mem_reads(3, 2, 0, sm.MEM_COEF) == ((0, True), (0, False))
