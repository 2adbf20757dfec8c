"""CFR cases: PAPR and EVM target on OFDM, random and directed generator overload."""
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path[:0] = [os.path.join(HERE, "..", "model"), HERE]

import sbd_aclr as aclr
import sbd_evm as evm
import sbd_model as sm
import sbd_waveform as wf
from cases_directed import spec_drops
from cases_stream import (CFR_COUNTERS, CHAINS, DRAIN, LANES, Program, closing_reads, db_above,
                          finish, load_pulse, setup_cfr)

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))

PAPR_TARGET_DB = 7.5
PAPR_MARGIN_DB = 0.02
EVM_TARGET = 0.025
ACLR_TARGET_DBC = -45.0
CFR_ACLR_LIMIT_DBC = -55.0

# The worst EVM of the records, rounded up. A record above it is a new fault,
# not the known miss.
EVM_CEILING = 0.0278


# PAPR and EVM target

# Both thresholds sit 0.07 dB under the PAPR target. The PAPR comes out 0.04
# to 0.05 dB above them, because the CFR lowers the mean output power, and
# the rest keeps every record PAPR_MARGIN_DB under the target, which is the
# spread of the 0.01 % point from record to record plus 0.01 dB. Stage 1
# cancels 70 % of each excess and stage 2 the rest, so that two close peaks
# are not both cancelled in full from their original heights.
TARGET_RMS = 0.32
TARGET_THRESHOLD_DB = 7.43
TARGET_GAIN1 = round(0.7 * sm.GAIN_UNITY)
TARGET_GAIN2 = sm.GAIN_UNITY
TARGET_WINDOW = 2

# One slot of 14 symbols of each carrier lies whole inside the record
TARGET_BEATS = 176000
TARGET_SYMBOLS = 14

# Record 0 is the one of cfr_target, and records 1 and 2 are the sweep's
RECORDS = 32
RECORD_GROUPS = 4


def record_seed(record, chain):
    return 80 + 100 * record + chain


def target_wave(samples, seed, chain):
    modulation = "256qam" if chain % 2 == 0 else "64qam"
    return wf.ofdm_2x100_symbols(samples, rms=TARGET_RMS, seed=seed, modulation=modulation,
                                 filtered=True)


def both_stages(x, thr1, thr2, pulse, gain1=TARGET_GAIN1, window=TARGET_WINDOW):
    """Both CFR stages of the model on x, which starts on a block and has whole blocks."""
    blocks = len(x) // 6
    ones = np.ones(blocks, np.int64)
    y, _, _ = sm.cfr_stage(x, ones, thr1 * ones, gain1 * ones, window * ones, pulse)
    y, _, _ = sm.cfr_stage(y, ones, thr2 * ones, TARGET_GAIN2 * ones, window * ones, pulse)
    return y


def record_figures(reference, output, carriers):
    """PAPR, time-domain EVM, EVM per carrier and the worse ACLR of one CFR output record."""
    for centre, windows, _ in carriers:
        if len(windows) < TARGET_SYMBOLS:
            raise AssertionError(f"carrier at {centre / 1e6:.0f} MHz has {len(windows)} whole symbols")
    spectrum = aclr.aclr(output)
    return {"papr": aclr.papr(output),
            "evm_band": aclr.evm(reference, output),
            "evm_carriers": evm.nr_evm(reference, output, [(c, w) for c, w, _ in carriers]),
            "aclr": max(spectrum["lower_dbc"], spectrum["upper_dbc"]),
            "samples": 3 * len(output)}


def target_figures(tvalid, tdata, result, start, last, carriers):
    """Figures of the DAC output against the input, per chain, over beats start .. last - 1."""
    figures = []
    for chain in range(CHAINS):
        accepted = tvalid[start:last, chain]
        if not accepted.all():
            raise AssertionError(f"chain {chain} has a gap in the measured record")
        reference = tdata[start:last, chain]
        output = result["dac_data"][start + sm.DP_LAT:last + sm.DP_LAT, chain]
        if not result["dac_valid"][start + sm.DP_LAT:last + sm.DP_LAT, chain].all():
            raise AssertionError(f"chain {chain} lost an accepted beat")
        figures.append(record_figures(reference, output, carriers[chain]))
    return figures


def target_case():
    """The stimulus of cfr_target, with its first and last beat, carriers and threshold."""
    threshold = db_above(TARGET_RMS, TARGET_THRESHOLD_DB)
    pulse = wf.carrier_pulse()
    program = Program()
    for chain in range(CHAINS):
        load_pulse(program, chain, pulse)
        setup_cfr(program, chain, threshold, threshold, TARGET_WINDOW, TARGET_GAIN1, TARGET_GAIN2)
    start = program.cycle
    last = start + TARGET_BEATS

    data = np.zeros((last, CHAINS, LANES, 2), np.int64)
    carriers = []
    for chain in range(CHAINS):
        wave, symbols = target_wave(3 * TARGET_BEATS, record_seed(0, chain), chain)
        data[start:, chain] = wf.to_beats(wave)
        carriers.append(symbols)
    valid = np.zeros((last, CHAINS), bool)
    valid[start:] = True

    closing_reads(program, last + DRAIN, CFR_COUNTERS)
    case = finish(program, valid, data, last, [(chain, threshold) for chain in range(CHAINS)])
    return case, start, last, carriers, threshold


def cfr_target():
    """Both CFR stages on 2 x 100 MHz OFDM, PAPR and EVM against the target."""
    case, start, last, carriers, threshold = target_case()
    result = sm.SbdModel().run(case[0], case[1], case[2])
    figures = target_figures(case[0], case[1], result, start, last, carriers)
    papr = max(f["papr"] for f in figures)
    evm_carriers = max(max(f["evm_carriers"]) for f in figures)
    evm_band = max(f["evm_band"] for f in figures)
    worst_aclr = max(f["aclr"] for f in figures)
    lines = [f"cfr_target: T1 = T2 = {threshold} ({TARGET_THRESHOLD_DB} dB above an input RMS "
             f"of {TARGET_RMS}), gains {TARGET_GAIN1} and {TARGET_GAIN2}, window {TARGET_WINDOW}, "
             f"carrier pulse, actuator bypass"]
    for chain, f in enumerate(figures):
        lower, upper = f["evm_carriers"]
        lines.append(f"chain {chain}: PAPR {f['papr']:.2f} dB at 0.01 %, EVM on the subcarriers "
                     f"{100 * lower:.2f} % (lower carrier) and {100 * upper:.2f} % (upper), "
                     f"over the band {100 * f['evm_band']:.2f} %, ACLR {f['aclr']:.1f} dBc, "
                     f"{f['samples']} samples")
    lines.append(f"worst: EVM on the subcarriers {100 * evm_carriers:.3f} % (target "
                 f"{100 * EVM_TARGET:.1f}), over the band {100 * evm_band:.3f} %, "
                 f"PAPR {papr:.3f} dB and ACLR {worst_aclr:.1f} dBc (judged on every record "
                 f"by cfr_records_*)")
    os.makedirs(os.path.join(ROOT, "build"), exist_ok=True)
    with open(os.path.join(ROOT, "build", "cfr_target.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")

    # The runner copies the first docstring line into meta.txt
    cfr_target.__doc__ = (f"Both CFR stages on 2 x 100 MHz OFDM, worst chain PAPR {papr:.2f} dB "
                          f"at 0.01 %, EVM {100 * evm_carriers:.2f} % on the subcarriers")
    cfr_target.figures = (papr, evm_carriers, evm_band, worst_aclr)
    cfr_target.lines = lines
    return case


# Target figures over many records

def record_chains(record):
    """Figures of every chain of one target record after both stages of the model."""
    threshold = db_above(TARGET_RMS, TARGET_THRESHOLD_DB)
    pulse = wf.carrier_pulse()
    figures = []
    for chain in range(CHAINS):
        wave, carriers = target_wave(3 * TARGET_BEATS, record_seed(record, chain), chain)
        y = both_stages(wave, threshold, threshold, pulse)
        figures.append(record_figures(wave, y, carriers))
    return record, figures


def dac_differences():
    """Samples per chain where the DAC output of cfr_target differs from both_stages."""
    case, start, last, _, threshold = target_case()
    result = sm.SbdModel().run(case[0], case[1], case[2])
    pulse = wf.carrier_pulse()
    counts = []
    for chain in range(CHAINS):
        x = case[1][start:last, chain].reshape(-1, 2)
        dac = result["dac_data"][start + sm.DP_LAT:last + sm.DP_LAT, chain].reshape(-1, 2)
        y = both_stages(x, threshold, threshold, pulse)
        counts.append(int(np.sum(np.any(dac != y, axis=1))))
    return counts


def group_records(group):
    if group not in range(RECORD_GROUPS):
        raise SystemExit(f"record groups run from 0 to {RECORD_GROUPS - 1}")
    size = RECORDS // RECORD_GROUPS
    return range(group * size, (group + 1) * size)


def judge_records(records, jobs=1):
    """Check PAPR, EVM ceiling and CFR output ACLR of every chain of the records.

    The figures of the other records come from both_stages, so the DAC output
    of the model must equal it on record 0, which cfr_target plays into the RTL.
    """
    papr_limit = PAPR_TARGET_DB - PAPR_MARGIN_DB
    print(f"T1 = T2 = {TARGET_THRESHOLD_DB} dB above an input RMS of {TARGET_RMS}, gains "
          f"{TARGET_GAIN1} and {TARGET_GAIN2}, window {TARGET_WINDOW}, carrier pulse. Limits: "
          f"PAPR {papr_limit:.2f} dB ({PAPR_TARGET_DB} dB target less {PAPR_MARGIN_DB} dB), "
          f"EVM on the subcarriers {100 * EVM_CEILING:.2f} %, ACLR {CFR_ACLR_LIMIT_DBC:.1f} dBc "
          f"({ACLR_TARGET_DBC:.0f} dBc at the PA output less 10 dB for the DPD)")
    passed = failed = 0
    if 0 in records:
        for chain, count in enumerate(dac_differences()):
            verdict = "PASS" if count == 0 else "FAIL"
            print(f"{verdict} record 0 chain {chain}: {count} DAC samples differ from both_stages")
            passed += count == 0
            failed += count != 0

    if jobs > 1:
        from concurrent.futures import ProcessPoolExecutor
        with ProcessPoolExecutor(max_workers=jobs) as pool:
            results = list(pool.map(record_chains, records))
    else:
        results = [record_chains(record) for record in records]

    rows = []
    for record, figures in results:
        for chain, f in enumerate(figures):
            evm_worst = max(f["evm_carriers"])
            checks = [("PAPR", f["papr"] <= papr_limit), ("EVM", evm_worst <= EVM_CEILING),
                      ("ACLR", f["aclr"] <= CFR_ACLR_LIMIT_DBC)]
            missed = [name for name, ok in checks if not ok]
            passed += len(checks) - len(missed)
            failed += len(missed)
            lower, upper = f["evm_carriers"]
            verdict = "FAIL " + " ".join(missed) if missed else "PASS"
            print(f"{verdict} record {record} chain {chain}: PAPR {f['papr']:.3f} dB, EVM on the "
                  f"subcarriers {100 * lower:.3f} / {100 * upper:.3f} %, over the band "
                  f"{100 * f['evm_band']:.3f} %, ACLR {f['aclr']:.1f} dBc")
            rows.append((f["papr"], evm_worst, f["evm_band"], f["aclr"]))

    papr, evm_worst, evm_band, aclr_dbc = np.array(rows).T
    print(f"{len(results)} records of {CHAINS} chains: PAPR {papr.min():.3f} to "
          f"{papr.max():.3f} dB (spread {papr.max() - papr.min():.3f} dB, worst {PAPR_TARGET_DB - papr.max():.3f} dB "
          f"under the target), EVM on the subcarriers of the worse carrier "
          f"{100 * evm_worst.min():.3f} to {100 * evm_worst.max():.3f} %, over the band "
          f"{100 * evm_band.min():.3f} to {100 * evm_band.max():.3f} %, ACLR "
          f"{aclr_dbc.min():.1f} to {aclr_dbc.max():.1f} dBc")
    print(f"{passed} passed, {failed} failed")
    return failed


# Pulse and stage settings in the model, on records other than the target's

SWEEP_SEEDS = tuple(record_seed(record, chain) for record in (1, 2) for chain in range(CHAINS))
SWEEP_SAMPLES = 3 * TARGET_BEATS


def sweep_point(item):
    """Worst figures over the sweep records for one pulse and stage 1 setting."""
    pulse, gain1, window, offset_db = item[1:]
    thr1 = db_above(TARGET_RMS, TARGET_THRESHOLD_DB + offset_db)
    thr2 = db_above(TARGET_RMS, TARGET_THRESHOLD_DB)
    worst = None
    for index, seed in enumerate(SWEEP_SEEDS):
        wave, carriers = target_wave(SWEEP_SAMPLES, seed, index)
        x = wave[:6 * (len(wave) // 6)]
        y = both_stages(x, thr1, thr2, pulse, gain1, window)
        f = record_figures(x, y, carriers)
        row = np.array([f["papr"], max(f["evm_carriers"]), f["evm_band"], f["aclr"]])
        worst = row if worst is None else np.maximum(worst, row)
    return item, worst


def sweep():
    from concurrent.futures import ProcessPoolExecutor
    hann = ("Hann-windowed sinc, 100 MHz", wf.cfr_pulse())
    carrier = ("least squares 93 / 107 MHz", wf.carrier_pulse())
    edge = ("least squares 99.2 / 107 MHz", wf.carrier_pulse(99.2e6, 107e6, 3.0))
    near = ("least squares 99.2 / 110 MHz", wf.carrier_pulse(99.2e6, 110e6))
    middle = ("least squares 99.2 / 114 MHz", wf.carrier_pulse(99.2e6, 114e6))
    wide = ("least squares 99.2 / 120 MHz", wf.carrier_pulse(99.2e6, 120e6))
    unity = sm.GAIN_UNITY
    points = [hann + (unity, 2, 0.0), carrier + (unity, 2, 0.0),
              carrier + (TARGET_GAIN1, 2, 0.0), carrier + (TARGET_GAIN1, 1, 0.0),
              carrier + (TARGET_GAIN1, 4, 0.0), carrier + (TARGET_GAIN1, 2, 0.3),
              edge + (TARGET_GAIN1, 2, 0.0), near + (TARGET_GAIN1, 2, 0.0),
              middle + (TARGET_GAIN1, 2, 0.0), wide + (TARGET_GAIN1, 2, 0.0)]
    print(f"worst of {len(SWEEP_SEEDS)} records of {SWEEP_SAMPLES} samples, T2 at "
          f"{TARGET_THRESHOLD_DB} dB, gain 2 {TARGET_GAIN2}")
    print("pulse, gain 1, window, T1 - T2 dB: PAPR dB, EVM on the subcarriers %, "
          "over the band %, ACLR dBc")
    with ProcessPoolExecutor(max_workers=2) as pool:
        for item, worst in pool.map(sweep_point, points):
            name, _, gain1, window, offset_db = item
            print(f"{name}, {gain1}, {window}, {offset_db}: {worst[0]:.2f}, "
                  f"{100 * worst[1]:.2f}, {100 * worst[2]:.2f}, {worst[3]:.1f}")


# EVM budget against the float counterpart of the block

# A pulse confined to the two carriers (occupied from 0.86 to 99.14 MHz off
# centre), long enough to leave nothing of note outside them
FLOOR_TAPS = 2047
FLOOR_EDGE = 99.14e6
FLOOR_TRANSITION = 1.0e6
BUDGET_LSB = 4

BUDGET_ROWS = [
    ("floor", "Float cancellation, pulse inside the carriers, threshold for a PAPR of 7.50 dB"),
    ("threshold", f"Thresholds at {TARGET_THRESHOLD_DB} dB above the input RMS"),
    ("pulse", "Recommended 128-tap pulse"),
    ("over", "Excess taken from the stage input, not after the pulses in flight"),
    ("block", "One peak per two-beat block"),
    ("drops", "Six generators per stage"),
    ("bit", "Bit-accurate block"),
]


def floor_pulse():
    from scipy import signal
    h = signal.firls(FLOOR_TAPS, [0, FLOOR_EDGE - FLOOR_TRANSITION, FLOOR_EDGE, wf.FS / 2],
                     [1, 1, 0, 0], fs=wf.FS)
    h *= 32768 / h[FLOOR_TAPS // 2]
    return np.stack([h, np.zeros_like(h)], axis=-1)


def budget_chain(chain):
    """EVM of every budget row on one target record, with the block's own block alignment."""
    threshold = db_above(TARGET_RMS, TARGET_THRESHOLD_DB)
    pulse = wf.carrier_pulse()
    program = Program()
    for k in range(CHAINS):
        load_pulse(program, k, pulse)
        setup_cfr(program, k, threshold, threshold, TARGET_WINDOW, TARGET_GAIN1, TARGET_GAIN2)
    wave, symbols = target_wave(3 * TARGET_BEATS, record_seed(0, chain), chain)
    carriers = [(centre, windows) for centre, windows, _ in symbols]
    lead = 6 * ((3 * program.cycle + 5) // 6)
    tail = (-(lead + len(wave))) % 6
    x = np.concatenate([np.zeros((lead, 2), np.int64), wave, np.zeros((tail, 2), np.int64)])
    gains = (TARGET_GAIN1, TARGET_GAIN2)

    def ideal(thr, h, peak_tap=sm.PEAK_TAP, **options):
        y = x
        for gain in gains:
            y, _ = sm.cfr_stage_ideal(y, thr, gain, TARGET_WINDOW, h, peak_tap=peak_tap,
                                      **options)
        return y[lead:lead + len(wave)]

    def figures(y):
        y = aclr.to_complex(y)
        spectrum = aclr.aclr(y)
        return {"papr": aclr.papr(y), "carriers": evm.nr_evm(wave, y, carriers),
                "band": aclr.evm(wave, y),
                "aclr": max(spectrum["lower_dbc"], spectrum["upper_dbc"])}

    rows = {}
    long_pulse = floor_pulse()
    rows["threshold"] = figures(ideal(threshold, long_pulse, FLOOR_TAPS // 2, in_flight=True))
    floor_thr = threshold * 10 ** ((PAPR_TARGET_DB - rows["threshold"]["papr"]) / 20)
    rows["floor"] = figures(ideal(floor_thr, long_pulse, FLOOR_TAPS // 2, in_flight=True))
    rows["pulse"] = figures(ideal(threshold, pulse, in_flight=True))
    rows["over"] = figures(ideal(threshold, pulse))
    rows["block"] = figures(ideal(threshold, pulse, per_block=True))
    counterpart = ideal(threshold, pulse, per_block=True, gens=sm.GENS)
    rows["drops"] = figures(counterpart)
    blocks = len(x) // 6
    ones = np.ones(blocks, np.int64)
    y = x
    for gain in gains:
        y, _, _ = sm.cfr_stage(y, ones, threshold * ones, gain * ones, TARGET_WINDOW * ones, pulse)
    y = y[lead:lead + len(wave)]
    rows["bit"] = figures(y)

    # A peak within an LSB of the threshold can be picked by one of the two only
    distance = np.abs(aclr.to_complex(y) - counterpart)
    rows["bit"]["apart"] = int(np.sum(distance > BUDGET_LSB))

    # Where the PAPR of the block sits above its threshold
    power_in = np.mean(sm.power(wave))
    power_out = np.mean(sm.power(y))
    top = np.quantile(sm.power(y), 1 - 1e-4)
    rows["bit"]["power_drop"] = 10 * np.log10(power_in / power_out)
    rows["bit"]["residual"] = 10 * np.log10(top / threshold ** 2)

    # A hard clip for comparison, which spreads its error over the whole band
    xc = aclr.to_complex(x)
    magnitude = np.maximum(np.abs(xc), 1.0)
    rows["clip"] = figures(np.where(magnitude > threshold, xc * threshold / magnitude, xc)
                           [lead:lead + len(wave)])
    rows["floor"]["threshold_db"] = TARGET_THRESHOLD_DB + 20 * np.log10(floor_thr / threshold)
    return chain, rows


def budget():
    from concurrent.futures import ProcessPoolExecutor
    with ProcessPoolExecutor(max_workers=2) as pool:
        chains = dict(pool.map(budget_chain, range(CHAINS)))
    chain, carrier = max(((k, c) for k in range(CHAINS) for c in range(2)),
                         key=lambda kc: chains[kc[0]]["bit"]["carriers"][kc[1]])
    rows = chains[chain]
    side = ("lower", "upper")[carrier]
    print(f"worst carrier: chain {chain}, {side} carrier; EVM in %, EVM squared in % squared")
    print("row: PAPR dB, EVM on the carrier, change of EVM squared, EVM over the band, ACLR dBc")
    before = 0.0
    for key, text in BUDGET_ROWS:
        f = rows[key]
        now = (100 * f["carriers"][carrier]) ** 2
        print(f"{text}: {f['papr']:.3f}, {np.sqrt(now):.3f}, {now - before:+.3f}, "
              f"{100 * f['band']:.3f}, {f['aclr']:.1f}")
        before = now
    clip = rows["clip"]
    print(f"hard clip at T2 for comparison: {clip['papr']:.3f}, "
          f"{100 * clip['carriers'][carrier]:.3f}, {100 * clip['band']:.3f}, {clip['aclr']:.1f}")
    for k in range(CHAINS):
        bit = chains[k]["bit"]
        floor = chains[k]["floor"]
        print(f"chain {k}: floor threshold {floor['threshold_db']:.3f} dB, floor EVM "
              f"{100 * floor['carriers'][0]:.3f} / {100 * floor['carriers'][1]:.3f} %, "
              f"bit-accurate EVM {100 * bit['carriers'][0]:.3f} / "
              f"{100 * bit['carriers'][1]:.3f} %, "
              f"output power {bit['power_drop']:.3f} dB below the input, 0.01 % point "
              f"{bit['residual']:.4f} dB above T2, {bit['apart']} samples more than "
              f"{BUDGET_LSB} LSB from the float counterpart")


# Random overload

def random_pulse(rng):
    angle = rng.uniform(0, 2 * np.pi)
    base = wf.cfr_pulse(bandwidth=rng.uniform(70e6, 120e6))[:, 0]
    pulse = np.stack([np.round(base * np.cos(angle)), np.round(base * np.sin(angle))], -1)
    pulse[sm.PEAK_TAP] = (32767, 0)
    return pulse.astype(np.int64)


def peak_train(rng, samples, low, high):
    """Bursts of single-sample peaks 1 to 24 samples apart, amplitudes in [low, high]."""
    x = np.zeros((samples, 2), np.int64)
    position = int(rng.integers(0, 60))
    while position < samples:
        burst_end = position + int(rng.integers(300, 1200))
        while position < min(burst_end, samples):
            amplitude = rng.uniform(low, high)
            angle = rng.uniform(0, 2 * np.pi)
            x[position] = (round(amplitude * np.cos(angle)), round(amplitude * np.sin(angle)))
            position += int(rng.integers(1, 25))
        position += int(rng.integers(50, 400))
    return x


def overload_random(seed):
    rng = np.random.default_rng(seed)
    program = Program()
    settings = []
    for chain in range(CHAINS):
        load_pulse(program, chain, random_pulse(rng))
        thr2 = int(rng.integers(7000, 18000))
        thr1 = int(np.clip(thr2 + rng.integers(-3000, 5000), 4000, 24000))
        window = int(rng.integers(1, 5))
        gain1, gain2 = (int(g) for g in rng.integers(14000, 30000, 2))
        setup_cfr(program, chain, thr1, thr2, window, gain1, gain2)
        settings.append((thr1, thr2, window))
    start = program.cycle + 4
    last = start + 3000

    # Low noise under the peak trains, random TDD gaps on every chain
    data = np.zeros((last, CHAINS, LANES, 2), np.int64)
    for chain in range(CHAINS):
        thr1, thr2, _ = settings[chain]
        noise = rng.normal(0, 0.1 * thr2, (3 * last, 2)).round().astype(np.int64)
        train = peak_train(rng, 3 * last, 0.8 * min(thr1, thr2), min(1.8 * max(thr1, thr2), 32000))
        x = np.where(np.any(train != 0, axis=1)[:, None], train, noise)
        data[:, chain] = np.clip(x, -32768, 32767).reshape(last, LANES, 2)
    valid = wf.random_valid(rng, last, mean_on=500, mean_off=50)
    valid[:start] = False

    # Stage 1 goes off and on again in traffic, stage 2 stays on for the bound check
    for cycle in range(start + 400, last - 400, 700):
        chain = int(rng.integers(0, CHAINS))
        window = settings[chain][2]
        program.at(cycle)
        program.chain_write(chain, sm.REG_CFR_CTRL, ((window - 1) << 4) | 2)
        program.chain_read(chain, sm.REG_CFR_DROP1)
        program.at(cycle + int(rng.integers(20, 200)))
        program.chain_write(chain, sm.REG_CFR_CTRL, ((window - 1) << 4) | 3)

    closing_reads(program, last + DRAIN, CFR_COUNTERS)
    case = finish(program, valid, data, last, [(chain, s[1]) for chain, s in enumerate(settings)])

    # The train must overload both stages of every chain
    state = sm.SbdModel().run(case[0], case[1], case[2])["state"]
    for chain, counts in enumerate(state["chains"]):
        if counts["drop1"] < 20 or counts["drop2"] - counts["resid"] < 5:
            raise AssertionError(f"chain {chain} is not overloaded: drop1 {counts['drop1']}, "
                                 f"drop2 {counts['drop2']}, resid {counts['resid']}")
    return case


def overload_random_101():
    """Random dense peak trains with random settings and TDD gaps, seed 101."""
    return overload_random(101)


def overload_random_202():
    """Random dense peak trains with random settings and TDD gaps, seed 202."""
    return overload_random(202)


def overload_random_303():
    """Random dense peak trains with random settings and TDD gaps, seed 303."""
    return overload_random(303)


# Directed lane overload

LANES_AMPLITUDE = 22000


def spec_allocations(x, T, W):
    """Block, offset and generator of every allocation of an always-enabled stage on x."""
    p = x[:, 0] * x[:, 0] + x[:, 1] * x[:, 1]
    at = lambda i: int(p[i]) if 0 <= i < len(p) else 0
    qualified = [at(i) > T * T and all(at(i) > at(i - k) for k in range(1, W + 1))
                 and all(at(i) >= at(i + k) for k in range(1, W + 1)) for i in range(len(p))]
    free_from = [0] * sm.GENS
    allocations = []
    for block in range(len(p) // 6):
        offsets = [o for o in range(6) if qualified[6 * block + o]]
        if not offsets:
            continue
        generator = next((g for g in range(sm.GENS) if free_from[g] <= block), None)
        if generator is None:
            continue
        winner = max(offsets, key=lambda o: (at(6 * block + o), -o))
        free_from[generator] = block + sm.GEN_BLOCKS
        allocations.append((block, winner, generator))
    return allocations


def lane_train(x, first_block, blocks, losers, rng):
    """Winner of block first_block + i at offset 5 - i % 6, with a smaller loser when asked.

    Winners step back one offset per block, so neighbouring peaks stay at least
    five samples apart and the stage sees one peak per block plus the loser.
    """
    for i in range(blocks):
        block = first_block + i
        offset = 5 - i % 6
        scale = 1.0 + 0.15 * rng.random()
        angle = rng.uniform(0, 2 * np.pi)
        amplitude = LANES_AMPLITUDE * scale
        x[6 * block + offset] = (round(amplitude * np.cos(angle)), round(amplitude * np.sin(angle)))
        if losers:
            spare = [o for o in (offset - 3, offset + 3, offset - 2, offset + 2) if 0 <= o < 6]
            angle = rng.uniform(0, 2 * np.pi)
            amplitude *= 0.85
            x[6 * block + spare[0]] = (round(amplitude * np.cos(angle)),
                                       round(amplitude * np.sin(angle)))


def overload_lanes():
    """Winning peaks in every block offset in turn while all generators are busy, both stages."""
    rng = np.random.default_rng(90)

    # Chain 0 stage 1 only, chain 1 stage 2 only, chains 2 and 3 both stages
    config = [(1, 1, 12000, 0x7FFF), (2, 1, 0x7FFF, 12000), (3, 1, 11000, 14000),
              (3, 2, 14000, 11000)]
    pulse = wf.cfr_pulse()
    program = Program()
    for chain, (enable, window, thr1, thr2) in enumerate(config):
        load_pulse(program, chain, pulse)
        setup_cfr(program, chain, thr1, thr2, window, enable=enable)
    start = program.cycle + 4
    first_block = start // 2 + 4
    blocks = 4 * sm.GEN_BLOCKS + 6
    last = 2 * (first_block + blocks) + 200

    data = np.zeros((last, CHAINS, LANES, 2), np.int64)
    for chain, (enable, window, thr1, thr2) in enumerate(config):
        x = np.zeros((3 * last, 2), np.int64)
        lane_train(x, first_block + chain, blocks, window == 1, rng)
        data[:, chain] = x.reshape(last, LANES, 2)
    valid = np.zeros((last, CHAINS), bool)
    valid[start:] = True

    closing_reads(program, last + DRAIN, CFR_COUNTERS)
    bounds = [(chain, c[3]) for chain, c in enumerate(config) if c[0] & 2]
    case = finish(program, valid, data, last, bounds)

    # Single-stage chains against the spec: drops and allocations at every offset
    result = sm.SbdModel().run(case[0], case[1], case[2])
    for chain, stage in ((0, 1), (1, 2)):
        enable, window, thr1, thr2 = config[chain]
        threshold = thr1 if stage == 1 else thr2
        x = np.where(case[0][:, chain, None, None], case[1][:, chain], 0).reshape(-1, 2)
        counts = result["state"]["chains"][chain]
        drops = counts["drop1"] if stage == 1 else counts["drop2"] - counts["resid"]
        want = spec_drops(x, threshold, window, 0, len(x) // 6)
        if drops != want:
            raise AssertionError(f"chain {chain} stage {stage} drops: model {drops}, spec {want}")
        allocations = spec_allocations(x, threshold, window)
        offsets = {offset for _, offset, _ in allocations}
        busy_blocks = blocks - len(allocations)
        if offsets != set(range(6)) or busy_blocks < 3 * (sm.GEN_BLOCKS - sm.GENS):
            raise AssertionError(f"chain {chain} covers offsets {sorted(offsets)} with "
                                 f"{busy_blocks} busy blocks")
    return case


CASES = [
    ("cfr_target", cfr_target),
    ("cfr_overload_random_101", overload_random_101),
    ("cfr_overload_random_202", overload_random_202),
    ("cfr_overload_random_303", overload_random_303),
    ("cfr_overload_lanes", overload_lanes),
]


# The figures are checked apart from the bit-exact case, so that a missed
# target never hides a mismatch between the block and the model
if __name__ == "__main__":
    options = sys.argv[1:]
    if options == ["--sweep"]:
        sweep()
        sys.exit(0)
    if options == ["--budget"]:
        budget()
        sys.exit(0)
    if options == ["--records"]:
        sys.exit(1 if judge_records(range(RECORDS), jobs=2) else 0)
    if len(options) == 2 and options[0] == "--group":
        sys.exit(1 if judge_records(group_records(int(options[1]))) else 0)
    if options:
        sys.exit("usage: cases_cfr.py [--sweep | --budget | --records | --group N]")

    # PAPR and ACLR are judged over all records by --group, the EVM target here
    cfr_target()
    evm_carriers = cfr_target.figures[1]
    print("\n".join(cfr_target.lines))
    met = evm_carriers <= EVM_TARGET
    print(f"{'PASS' if met else 'FAIL'} EVM on the subcarriers {100 * evm_carriers:.3f} % "
          f"against {100 * EVM_TARGET:.1f} %")
    print("1 passed, 0 failed" if met else "0 passed, 1 failed")
    sys.exit(0 if met else 1)
