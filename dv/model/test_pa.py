"""Checks of the PA and observation receiver models, and of the SV twins against them."""

import os
import struct
import subprocess
import sys

import numpy as np
import pytest

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import sbd_pa as sp  # noqa: E402

BUILD = os.path.join(sp.ROOT, "build", "pa")
SOURCES = [os.path.join(sp.ROOT, "dv", "tb", name)
           for name in ("tb_pa.sv", "tb_orx.sv", "tb_pa_bench.sv")]
CYCLES = 700


def stimulus(rng, cycles=CYCLES):
    """Random complex beats near -10 dBFS with TDD gaps and chain switches."""
    iq = rng.normal(0, 0.3 * 32768 / np.sqrt(2), (cycles, 4, 3, 2))
    iq = np.clip(np.round(iq), -32768, 32767).astype(np.int64)
    valid = np.ones((cycles, 4), bool)
    valid[150:190, 0] = False
    valid[400:430, 2] = False
    valid[600:, 3] = False
    iq[~valid] = 0
    sel = np.zeros(cycles, np.int64)
    sel[250:] = 2
    sel[450:] = 3
    sel[640:] = 1
    return iq, valid, sel


def beat_word(beat):
    word = 0
    for lane in range(3):
        word |= (int(beat[lane][0]) & 0xFFFF) << (32 * lane)
        word |= (int(beat[lane][1]) & 0xFFFF) << (32 * lane + 16)
    return word


@pytest.fixture(scope="module")
def bench():
    obj = os.path.join(BUILD, "obj_pa_bench")
    os.makedirs(BUILD, exist_ok=True)
    subprocess.run(["verilator", "--binary", "--timing", "-j", "2", "-Wno-fatal",
                    "--top-module", "tb_pa_bench", "-Mdir", obj] + SOURCES,
                   check=True, capture_output=True)
    return os.path.join(obj, "Vtb_pa_bench")


def run_bench(bench, iq, valid, sel, params):
    stim = os.path.join(BUILD, "stim.txt")
    out = os.path.join(BUILD, "out.txt")
    with open(stim, "w") as f:
        for c in range(len(sel)):
            mask = sum(1 << k for k in range(4) if valid[c, k])
            words = " ".join(f"{beat_word(iq[c, k]):024x}" for k in range(4))
            f.write(f"{sel[c]:x} {mask:x} {words}\n")
    subprocess.run([bench, f"+stim={stim}", f"+out={out}"] + params.plusargs(),
                   check=True, capture_output=True, cwd=sp.ROOT)

    pa = np.zeros((len(sel), 4, 3), complex)
    pa_valid = np.zeros((len(sel), 4), bool)
    codes = np.zeros((len(sel), 3, 2), np.int64)
    tvalid = np.zeros(len(sel), bool)
    with open(out) as f:
        lines = f.read().split("\n")
    for c in range(len(sel)):
        fields = lines[c].split()
        bits = [struct.unpack(">d", bytes.fromhex(v))[0] for v in fields[:24]]
        pa[c] = (np.array(bits[0::2]) + 1j * np.array(bits[1::2])).reshape(4, 3)
        pa_valid[c] = [(int(fields[24], 16) >> k) & 1 for k in range(4)]
        tvalid[c] = int(fields[25], 16) == 1
        word = int(fields[26], 16)
        for lane in range(3):
            for part in range(2):
                v = (word >> (32 * lane + 16 * part)) & 0xFFFF
                codes[c, lane, part] = v - 0x10000 if v & 0x8000 else v
    return pa, pa_valid, codes, tvalid


def model(iq, valid, sel, params):
    pa = np.stack([sp.pa(sp.beats_to_complex(iq[:, k])).reshape(-1, 3) for k in range(4)], axis=1)
    pa_in = np.concatenate([np.zeros((1, 4, 3), complex), pa[:-1]])
    valid_in = np.concatenate([np.zeros((1, 4), bool), valid[:-1]])
    codes, tvalid = sp.orx(pa_in, valid_in, sel, params)
    return pa, codes, tvalid


def test_compression_at_drive():
    assert abs(sp.compression_db(sp.PEAK_AMPLITUDE) - 2.0) <= 0.3
    # compression grows with drive and the output amplitude keeps rising to full scale
    levels = np.linspace(0.05, 1.0, 40)
    out = np.array([abs(sp.static_gain(a)) * a for a in levels])
    assert np.all(np.diff(out) > 0)
    assert sp.compression_db(0.3) < sp.compression_db(sp.PEAK_AMPLITUDE)


def test_sv_matches_model(bench):
    rng = np.random.default_rng(5)
    iq, valid, sel = stimulus(rng)
    params = sp.OrxParams(delay=41, frac=0.62, gain_db=-2.5, phase_deg=-40.0,
                          dc_i=-20.5, dc_q=9.0, noise_dbfs=-60.0, seed=77)
    pa_sv, valid_sv, codes_sv, tvalid_sv = run_bench(bench, iq, valid, sel, params)
    pa_np, codes_np, tvalid_np = model(iq, valid, sel, params)

    scale = np.abs(pa_np).max()
    assert scale > 0.1
    assert np.abs(pa_sv - pa_np).max() <= 1e-9 * scale
    assert np.array_equal(valid_sv, valid)
    assert np.array_equal(tvalid_sv, tvalid_np)
    assert 0 < tvalid_np.sum() < len(tvalid_np)
    assert np.array_equal(codes_sv, codes_np)
    assert np.abs(codes_np).max() > 1000


def test_orx_delay_gain_and_dc():
    # a slow tone delayed by D + frac, scaled and offset, with the noise far below one LSB
    # and the error of the short fractional-delay filter (below 1e-3 at 20 MHz) under two LSB
    params = sp.OrxParams(delay=20, frac=0.3, gain_db=-3.0, phase_deg=60.0,
                          dc_i=5.0, dc_q=-3.0, noise_dbfs=-200.0)
    cycles = 400
    n = np.arange(3 * cycles)
    omega = 2 * np.pi * 20e6 / 983.04e6
    tone = 0.5 * np.exp(1j * omega * n)
    pa_out = np.stack([tone.reshape(cycles, 3)] * 4, axis=1)
    valid = np.ones((cycles, 4), bool)
    codes, tvalid = sp.orx(pa_out, valid, np.zeros(cycles, np.int64), params)

    gain = 10 ** (-3 / 20) * np.exp(1j * np.pi / 3)
    expect = 8192 * gain * 0.5 * np.exp(1j * omega * (n - 20.3)) + (5 - 3j)
    got = codes.reshape(-1, 2)
    got = got[:, 0] + 1j * got[:, 1]
    steady = slice(40, None)
    assert np.abs(got[steady] - expect[steady]).max() < 0.0015 * 8192 * 0.5 * 10 ** (-3 / 20) + 1
    assert not tvalid[:7].any() and tvalid[7:].all()


def test_orx_clipping_and_gating():
    params = sp.OrxParams(delay=6, frac=0.0, gain_db=0.0, phase_deg=0.0,
                          dc_i=0.0, dc_q=0.0, noise_dbfs=-200.0)
    cycles = 60
    pa_out = np.full((cycles, 4, 3), 1.5 - 1.5j)
    valid = np.ones((cycles, 4), bool)
    valid[20:30, 1] = False
    sel = np.ones(cycles, np.int64)
    codes, tvalid = sp.orx(pa_out, valid, sel, params)
    assert np.all(codes[10:, :, 0] == 8191) and np.all(codes[10:, :, 1] == -8192)
    # six samples of delay: the gap of beats 20 to 29 covers output beats 22 to 31
    expect = np.ones(cycles, bool)
    expect[:2] = False
    expect[22:32] = False
    assert np.array_equal(tvalid, expect)


def test_drive_and_spectral_regrowth():
    import sbd_aclr as sa

    x = sp.beats_to_complex(sp.cfr_drive(6 * 32768))
    assert abs(10 * np.log10(np.mean(np.abs(x) ** 2)) - sp.DRIVE_RMS_DBFS) < 0.3
    assert abs(sa.papr(x) - sp.DRIVE_PAPR_DB) < 0.3
    before = sa.aclr(x)
    after = sa.aclr(sp.pa(x))
    for side in ("lower_dbc", "upper_dbc"):
        assert after[side] > before[side] + 6


@pytest.mark.parametrize("rms", [0.18, 0.32])
def test_filtered_source_aclr(rms):
    import sbd_aclr as sa
    import sbd_waveform as wf

    iq = wf.ofdm_2x100(6 * 32768, rms=rms, seed=3, filtered=True)
    x = sp.beats_to_complex(iq)
    assert abs(np.sqrt(np.mean(np.abs(x) ** 2)) - rms) < 1e-3 * rms
    assert 9.0 < sa.papr(x) < 10.5
    result = sa.aclr(x)
    assert max(result["lower_dbc"], result["upper_dbc"]) <= -60
    low, high = result["carrier_power"]
    assert abs(10 * np.log10(low / high)) < 0.3
    assert (low + high) / np.mean(np.abs(x) ** 2) > 0.99

    # played in a loop, the jump from the last sample to the first is as clean
    looped = sa.aclr(np.roll(x, len(x) // 2))
    assert max(looped["lower_dbc"], looped["upper_dbc"]) <= -60

    # the unfiltered source of the same seed is held back by its own leakage
    plain = sa.aclr(sp.beats_to_complex(wf.ofdm_2x100(6 * 32768, rms=rms, seed=3)))
    assert max(plain["lower_dbc"], plain["upper_dbc"]) > -50
