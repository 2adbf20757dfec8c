"""OFDM and random stream cases, all four chains compared at every output."""
import numpy as np

import sbd_model as sm
import sbd_waveform as wf

CHAINS = sm.CHAINS
LANES = sm.LANES
FULL = sm.MAX32
DRAIN = sm.DP_LAT + 20


class Program:
    """APB commands placed one every two cycles from a running cursor."""

    def __init__(self, cycle=2):
        self.cmds = []
        self.cycle = cycle
        self.tbl_gain = 0

    def at(self, cycle):
        self.cycle = max(self.cycle, cycle)

    def write(self, addr, data, strb=None):
        command = ("W", self.cycle, addr, data & FULL)
        self.cmds.append(command if strb is None else command + (strb,))
        self.cycle += 2

    def read(self, addr, mask=None):
        self.cmds.append(("R", self.cycle, addr) if mask is None
                         else ("R", self.cycle, addr, mask))
        self.cycle += 2

    def chain_write(self, chain, offset, data):
        self.write(sm.chain_addr(chain, offset), data)

    def chain_read(self, chain, offset):
        self.read(sm.chain_addr(chain, offset))


# Register sequences

def load_pulse(program, chain, pulse):
    program.write(sm.REG_PULSE_ADDR, chain << 12)
    for tap in pulse:
        program.write(sm.REG_PULSE_DATA, wf.pack_iq(*tap))


def load_tables(program, chain, gains, slopes, entries=64):
    """Write entries 0 .. entries-1 of all eight tables, skipping repeated gains."""
    for table in range(8):
        if table == 0 or entries < 64:
            program.write(sm.REG_TBL_ADDR, (chain << 12) | (table << 6))
        for entry in range(entries):
            gain = wf.pack_iq(*gains[table, entry])
            if gain != program.tbl_gain:
                program.write(sm.REG_TBL_GAIN, gain)
                program.tbl_gain = gain
            program.write(sm.REG_TBL_SLOPE, wf.pack_iq(*slopes[table, entry]))


def commit(program, chain, lane, ahead=30):
    """Request a swap a little ahead of the COMMIT write and return its beat name."""
    point = program.cycle + ahead
    program.chain_write(chain, sm.REG_COMMIT_BEAT, point)
    program.chain_write(chain, sm.REG_COMMIT, lane)
    program.at(point + 2)
    return point


def activate(program, chain, gains, slopes, lane, shift=0, taps=sm.RST_ACT_TAPS, entries=64):
    """Load the shadow bank in bypass, swap it in and clear bypass."""
    program.chain_write(chain, sm.REG_ACT_TAPS, taps)
    program.chain_write(chain, sm.REG_ACT_CTRL, 1 | (shift << 4))
    load_tables(program, chain, gains, slopes, entries)
    commit(program, chain, lane)
    program.chain_read(chain, sm.REG_ACT_STATUS)
    program.chain_write(chain, sm.REG_ACT_CTRL, shift << 4)


def setup_cfr(program, chain, thr1, thr2, window, gain1=sm.GAIN_UNITY, gain2=sm.GAIN_UNITY,
              enable=3):
    program.chain_write(chain, sm.REG_CFR_THR1, thr1)
    program.chain_write(chain, sm.REG_CFR_THR2, thr2)
    program.chain_write(chain, sm.REG_CFR_GAIN1, gain1)
    program.chain_write(chain, sm.REG_CFR_GAIN2, gain2)
    program.chain_write(chain, sm.REG_CFR_CTRL, (window - 1) << 4)
    program.chain_write(chain, sm.REG_CFR_CTRL, ((window - 1) << 4) | enable)


def closing_reads(program, start, chain_regs=(), global_regs=(sm.REG_IRQ_STATUS,)):
    """Reads after the outputs have drained, CFR_RESID and CFR_DROP2 last."""
    program.at(start)
    for chain in range(CHAINS):
        for offset in chain_regs:
            program.chain_read(chain, offset)
    for addr in global_regs:
        program.read(addr)
    program.read(sm.REG_BEAT_COUNT)


CFR_COUNTERS = (sm.REG_CFR_DROP1, sm.REG_CFR_RESID, sm.REG_CFR_DROP2)


def finish(program, valid, data, last, bounds=()):
    """Cut the stream at beat last and pad it with idle cycles up to the last command."""
    cycles = program.cycle + 2
    valid_out = np.zeros((cycles, CHAINS), bool)
    data_out = np.zeros((cycles, CHAINS, LANES, 2), np.int64)
    valid_out[:last] = valid[:last]
    data_out[:last] = data[:last]
    return valid_out, data_out, program.cmds, list(bounds)


# Stimulus helpers

def ofdm_beats(beats, rms, seed, modulation="256qam"):
    return wf.to_beats(wf.ofdm_2x100(3 * beats, rms=rms, seed=seed, modulation=modulation))


def ofdm_chains(beats, rms, seed):
    data = np.zeros((beats, CHAINS, LANES, 2), np.int64)
    for chain in range(CHAINS):
        modulation = "256qam" if chain % 2 == 0 else "64qam"
        data[:, chain] = ofdm_beats(beats, rms[chain], seed + chain, modulation)
    return data


def tdd_valid(cycles, period, on, start=1, stagger=0):
    valid = np.zeros((cycles, CHAINS), bool)
    for chain in range(CHAINS):
        phase = np.arange(cycles) - start - stagger * chain
        valid[:, chain] = (phase >= 0) & (phase % period < on)
    return valid


def db_above(rms, db):
    return int(round(rms * 32768 * 10 ** (db / 20)))


def magnitude_clip(data, limit):
    """Scale down samples whose magnitude exceeds limit (in LSB)."""
    magnitude = np.sqrt(sm.power(data).astype(float))[..., None]
    scale = np.minimum(1.0, limit / np.maximum(magnitude, 1.0))
    return np.trunc(data * scale).astype(np.int64)


# Cases

def stream_bypass_tdd():
    """Bypass pass-through of OFDM with TDD gaps and garbage in the gaps."""
    last = 2200
    data = ofdm_chains(last, (0.12, 0.18, 0.25, 0.32), seed=10)
    valid = tdd_valid(last, period=700, on=520, stagger=37)
    valid[:, 3] &= np.random.default_rng(11).random(last) < 0.9

    program = Program()
    program.read(sm.REG_ID)
    program.write(sm.REG_IRQ_ENABLE, 0xFFFF)
    for chain in range(CHAINS):
        program.chain_read(chain, sm.REG_ACT_CTRL)
        program.chain_read(chain, sm.REG_ACT_TAPS)
    closing_reads(program, last + DRAIN, CFR_COUNTERS + (sm.REG_ACT_STATUS, sm.REG_CFR_CTRL))
    return finish(program, valid, data, last)


def stream_identity():
    """Identity tables loaded in traffic, committed and bypass cleared chain by chain."""
    gains, slopes = wf.identity_tables()
    program = Program()
    for chain in range(CHAINS):
        activate(program, chain, gains, slopes, lane=chain % 3)
    active = program.cycle
    last = active + 600

    data = ofdm_chains(last, (0.2, 0.16, 0.22, 0.3), seed=20)
    valid = np.ones((last, CHAINS), bool)
    for chain in range(CHAINS):
        gap = 300 + 1100 * chain
        valid[gap:gap + 90, chain] = False
    valid[active + 200:active + 260] = False

    closing_reads(program, last + DRAIN, (sm.REG_ACT_STATUS, sm.REG_ACT_CTRL))
    return finish(program, valid, data, last)


def stream_smooth_tables():
    """Random smooth tables with several tables per data tap, index shifts 0 to 3."""
    rng = np.random.default_rng(30)
    entries = 32

    # Several tables per data tap, with index taps 0-3 on each
    taps = (0x4321C840, 0x7F2A9140, 0xFA8D9510, 0xC840C840)
    shifts = (0, 1, 2, 3)
    program = Program()
    for chain in range(CHAINS):
        gains, slopes = wf.smooth_tables(rng, strength=0.1)
        activate(program, chain, gains, slopes, lane=(chain + 1) % 3, shift=shifts[chain],
                 taps=taps[chain], entries=entries)
    last = program.cycle + 700

    # Keep |x|^2 below entry 32 of the shifted index, so every entry read was written
    data = np.zeros((last, CHAINS, LANES, 2), np.int64)
    for chain in range(CHAINS):
        limit = 32768 * 2.0 ** ((-1 - shifts[chain]) / 2) * 0.98
        raw = ofdm_beats(last, 0.3 * limit / 32768, seed=31 + chain)
        data[:, chain] = magnitude_clip(raw, limit)
    valid = tdd_valid(last, period=900, on=800, stagger=61)

    closing_reads(program, last + DRAIN, (sm.REG_ACT_STATUS,))
    return finish(program, valid, data, last)


def stream_cfr_ofdm():
    """Both CFR stages on OFDM at 6 to 7 dB above RMS, chains brought up one by one."""
    rms = (0.18, 0.15, 0.2, 0.17)
    thr_db = ((7.0, 6.5), (6.0, 6.0), (7.0, 6.0), (6.5, 6.0))
    gain1 = (sm.GAIN_UNITY, sm.GAIN_UNITY, 22000, sm.GAIN_UNITY)
    gain2 = (sm.GAIN_UNITY, sm.GAIN_UNITY, sm.GAIN_UNITY, 17000)
    pulse = wf.cfr_pulse()
    program = Program()
    starts = []
    bounds = []
    for chain in range(CHAINS):
        load_pulse(program, chain, pulse)
        thr1, thr2 = (db_above(rms[chain], db) for db in thr_db[chain])
        setup_cfr(program, chain, thr1, thr2, window=chain + 1, gain1=gain1[chain],
                  gain2=gain2[chain])
        starts.append(program.cycle)
        bounds.append((chain, thr2))
    last = starts[-1] + 1800

    data = ofdm_chains(last, rms, seed=40)
    valid = np.zeros((last, CHAINS), bool)
    for chain in range(CHAINS):
        valid[starts[chain]:, chain] = True
        gap = starts[chain] + 700 + 50 * chain
        valid[gap:gap + 80, chain] = False

    closing_reads(program, last + DRAIN, CFR_COUNTERS)
    return finish(program, valid, data, last, bounds)


def stream_full_scale():
    """Full-scale and clipping input through bypass, CFR, gain tables and index saturation."""
    rng = np.random.default_rng(50)
    program = Program()

    # Chain 0 bypass, chain 1 CFR only, chain 2 gain 1.5, chain 3 CFR and shift 3
    pulse = wf.cfr_pulse()
    load_pulse(program, 1, pulse)
    setup_cfr(program, 1, 16000, 16000, window=2)
    load_pulse(program, 3, pulse)
    setup_cfr(program, 3, 20000, 19000, window=3, gain1=30000, gain2=20000)

    points = np.zeros((8, 65, 2), np.int64)
    points[0, :, 0] = 24576
    points[5, :, 1] = np.linspace(-2000, 4000, 65).round()
    gains, slopes = wf.table_from_points(points)
    activate(program, 2, gains, slopes, lane=2)
    points = np.zeros((8, 65, 2), np.int64)
    points[0, :, 0] = np.linspace(16384, 20000, 65).round()
    points[1, :, 0] = -3000
    gains, slopes = wf.table_from_points(points)
    activate(program, 3, gains, slopes, lane=0, shift=3, taps=0x76543240)
    start = program.cycle
    segment = 300
    last = start + 4 * segment

    # Corners of the I/Q square, random full scale and clipped OFDM
    corners = np.array([[32767, 32767], [-32768, -32768], [-32768, 32767], [32767, -32768],
                        [32767, 0], [0, -32768], [-32768, 0], [0, 32767]])
    data = np.zeros((last, CHAINS, LANES, 2), np.int64)
    for chain in range(CHAINS):
        pick = rng.integers(0, len(corners), (segment, LANES))
        data[start:start + segment, chain] = corners[pick]
        data[start + segment:start + 2 * segment, chain] = wf.random_iq(rng, (segment, LANES))
        data[start + 2 * segment:, chain] = ofdm_beats(2 * segment, 0.5, seed=51 + chain)
    valid = np.zeros((last, CHAINS), bool)
    valid[start:] = True
    valid[start + segment - 5:start + segment + 5, 1:3] = False

    # Status first, then the interrupt enabled, cleared bit by bit
    closing_reads(program, last + DRAIN, CFR_COUNTERS + (sm.REG_ACT_STATUS,))
    program.write(sm.REG_IRQ_ENABLE, 0xFFFF)
    program.read(sm.REG_IRQ_STATUS)
    program.write(sm.REG_IRQ_STATUS, 1 << (sm.IRQ_ACT_SAT + 2))
    program.read(sm.REG_IRQ_STATUS)
    program.write(sm.REG_IRQ_STATUS, 0xFFFF)
    program.read(sm.REG_IRQ_STATUS)
    return finish(program, valid, data, last)


def stream_random():
    """Random beats with random tvalid through both CFR stages, random settings per chain."""
    rng = np.random.default_rng(60)
    program = Program()
    bounds = []
    for chain in range(CHAINS):
        angle = rng.uniform(0, 2 * np.pi) if chain % 2 else 0.0
        base = wf.cfr_pulse(bandwidth=rng.uniform(70e6, 110e6))[:, 0]
        pulse = np.stack([np.round(base * np.cos(angle)), np.round(base * np.sin(angle))], -1)
        pulse[sm.PEAK_TAP] = (32767, 0)
        load_pulse(program, chain, pulse.astype(np.int64))
        thr2 = int(rng.integers(9000, 20000))
        thr1 = thr2 + int(rng.integers(-1000, 3000))
        gain = int(rng.integers(16000, sm.GAIN_UNITY + 1))
        setup_cfr(program, chain, thr1, thr2, window=int(rng.integers(1, 5)), gain1=gain)
        bounds.append((chain, thr2))
    start = program.cycle
    last = start + 1600

    # Gaussian bursts of random level, some of them near full scale
    data = np.zeros((last, CHAINS, LANES, 2), np.int64)
    for chain in range(CHAINS):
        for begin in range(0, last, 50):
            level = rng.choice([1500, 4000, 7000, 11000])
            block = rng.normal(0, level, (50, LANES, 2)).round()
            data[begin:begin + 50, chain] = np.clip(block, -32768, 32767)[:last - begin]
    valid = rng.random((last, CHAINS)) < rng.uniform(0.5, 0.95, CHAINS)
    valid[:start] = False

    for cycle in range(start + 100, last, 300):
        program.at(cycle)
        program.chain_read(int(rng.integers(0, CHAINS)), sm.REG_CFR_CTRL)
        program.read(sm.REG_PULSE_ADDR)
    closing_reads(program, last + DRAIN, CFR_COUNTERS)
    return finish(program, valid, data, last, bounds)


def stream_throughput():
    """Every beat valid on every chain for 3,300 cycles while CFR is brought up."""
    last = 3300
    rms = (0.2, 0.18, 0.16, 0.22)
    data = ofdm_chains(last, rms, seed=70)
    valid = np.ones((last, CHAINS), bool)

    pulse = wf.cfr_pulse()
    program = Program()
    for chain in range(CHAINS):
        load_pulse(program, chain, pulse)
        thr = db_above(rms[chain], 6.5)
        setup_cfr(program, chain, thr, thr, window=4 - chain)
    for cycle in range(program.cycle + 100, last, 400):
        program.at(cycle)
        program.read(sm.REG_BEAT_COUNT)
    closing_reads(program, last + DRAIN, CFR_COUNTERS)
    return finish(program, valid, data, last)


CASES = [
    ("stream_bypass_tdd", stream_bypass_tdd),
    ("stream_identity", stream_identity),
    ("stream_smooth_tables", stream_smooth_tables),
    ("stream_cfr_ofdm", stream_cfr_ofdm),
    ("stream_full_scale", stream_full_scale),
    ("stream_random", stream_random),
    ("stream_throughput", stream_throughput),
]
