#!/usr/bin/env python3
"""Closed-loop adaptation cases: engine results read back and compared with the adaptation model."""
import argparse
import math
import os
import sys

import numpy as np
import scipy.linalg

import loop
import sbd_adapt_model as am

sm = loop.sm

# Registers and memories beyond those of loop.py
REG_LOADING = 0x060
REG_MU = 0x064
REG_REFINED_LOADING = 0x078
REG_REFINE = 0x068
REG_ALIGN_RATIO = 0x05C
REG_RETRY = 0x050
REG_LOW_POWER = 0x058
RST_LOW_POWER = 0x00100000
ALIGN_REGS = {"align_delay": 0x090, "gain_i": 0x094, "gain_q": 0x098, "dc_i": 0x09C,
              "dc_q": 0x0A0, "recip_i": 0x0A4, "recip_q": 0x0A8, "recip_shift": 0x0AC,
              "farrow0": 0x0B0, "farrow1": 0x0B4, "farrow2": 0x0B8, "farrow3": 0x0BC}
MEM_Z, MEM_Y, MEM_ACC, MEM_CURRENT, MEM_PREVIOUS, MEM_PENDING, MEM_SOLUTION = range(7)
SEQ_SINGLE = 1
SEQ_STEP_CAPTURE, SEQ_STEP_ALIGN = 2, 3
SEQ_STEP_GENERATE, SEQ_STEP_VERIFY_BEFORE, SEQ_STEP_COMMIT, SEQ_STEP_VERIFY_AFTER = 6, 7, 8, 9
SEQ_STOP_PENDING = 1 << 9
ITER_DONE, ROLLBACK, SKIPPED, PIVOT_FAIL, ALIGN_FAIL = (1 << (16 + k) for k in range(5))
ENGINE_FAILS = SKIPPED | PIVOT_FAIL | ALIGN_FAIL

CAPTURE_BEATS = 2731
ACC_ITEMS = 326
ADDR_B, ADDR_EE, ADDR_EZ = 300, 324, 325
SOLUTION_ITEMS = 2 * am.COLUMNS
ALIGN_RATIO = 20
LOADING = 2

# Receiver as set in tb_orx, and the delay of its two registers
ORX_DELAY = 37
ORX_FRAC = 0.35
ORX_REGISTERS = 6
DELAY_TOLERANCE = 0.1
# Noise off, so two captures of the repeated stimulus are the same
QUIET_RECEIVER = ["+orx_noise_dbfs=-300"]

STEP_TIMEOUT = 400_000
IDLE_TIMEOUT = 50_000
ITER_TIMEOUT = 800_000
ITER_BUDGET = 250_000
ROTATION_SPACING = 5 * loop.PERIOD

RESET_TAPS = 0x76543210


def taps_word(pairs):
    return sum(((l << 2) | m) << (4 * t) for t, (m, l) in enumerate(pairs))


# Table 2 shares data tap 0 with tables 0 and 1, table 4 repeats table 1
TAP_SET = taps_word([(0, 0), (0, 1), (0, 2), (1, 0), (0, 1), (2, 0), (1, 3), (3, 2)])


def coefficients(taps, seed):
    """Near-identity Q4.14 coefficients with small terms on every unmasked column."""
    rng = np.random.default_rng(seed)
    coef = am.cplx(rng.integers(-300, 300, am.COLUMNS), rng.integers(-300, 300, am.COLUMNS))
    coef[0] = 16384 + 150j
    coef[1] = -1200 + 350j
    coef[am.masked_columns(taps)] = 0
    return coef


# Script pieces

def prepare_chain(script, chain, taps, shift, coef):
    """Current coefficients and their tables in both banks, then bypass off."""
    if taps != RESET_TAPS:
        script.write(sm.chain_addr(chain, sm.REG_ACT_TAPS), taps)
    script.write(sm.chain_addr(chain, sm.REG_ACT_CTRL), 1 | (shift << 4))

    write_coefficients(script, chain, coef)

    loop.load_both_banks(script, chain, *chain_tables(coef, taps, shift))
    script.read(sm.chain_addr(chain, sm.REG_ACT_STATUS), 0xF, 0xD)
    script.write(sm.chain_addr(chain, sm.REG_ACT_CTRL), shift << 4)


def write_coefficients(script, chain, coef):
    script.write(loop.REG_MEM_ADDR, (chain << 20) | (MEM_CURRENT << 16))
    for word in coefficient_words(coef):
        script.write(loop.REG_MEM_DATA, word)


def read_memory(script, chain, memory, words, tag):
    script.write(loop.REG_MEM_ADDR, (chain << 20) | (memory << 16))
    for index in range(words):
        script.read(loop.REG_MEM_DATA, label=(tag, memory, index))


def run_iteration(script, tag, chain, rotation=0, refine=0, stop=True, start_at=None):
    """One single iteration, stopped at the end of generate so the main capture stays readable."""
    script.write(REG_REFINE, refine)
    script.write(loop.REG_SEQ_CTRL, SEQ_SINGLE | (chain << 4) | (rotation << 12))
    script.write(sm.REG_IRQ_STATUS, 0xFFFFFFFF)

    # Start at a fixed beat count. Polls are 16 cycles apart and every wait
    # moves the script by a multiple of 16, so the match is exact when the
    # wait sits on a multiple of 16.
    if start_at is not None:
        script.at((script.cycle + 15) & ~15)
        script.wait(sm.REG_BEAT_COUNT, 0xFFFFFFF0, start_at, 2 * ROTATION_SPACING,
                    label=(tag, "aligned"))
    script.read(sm.REG_BEAT_COUNT, label=(tag, "start"))
    script.write(loop.REG_SEQ_CMD, loop.SEQ_START)

    if stop:
        script.wait(loop.REG_SEQ_STATUS, 0xF, SEQ_STEP_GENERATE, STEP_TIMEOUT, label=(tag, "generate"))
        script.write(loop.REG_SEQ_CMD, loop.SEQ_STOP)
        script.wait(loop.REG_SEQ_STATUS, loop.SEQ_BUSY, 0, IDLE_TIMEOUT, label=(tag, "idle"))
    else:
        script.wait(sm.REG_IRQ_STATUS, loop.IRQ_ENGINE, 0, ITER_TIMEOUT, not_equal=True,
                    label=(tag, "event"))
        script.wait(loop.REG_SEQ_STATUS, loop.SEQ_BUSY, 0, IDLE_TIMEOUT, label=(tag, "idle"))

    for name, addr in [("irq", sm.REG_IRQ_STATUS), ("status", loop.REG_SEQ_STATUS),
                       ("iter_cycles", loop.REG_ITER_CYCLES),
                       ("unrefined", loop.REG_UNREFINED_ERR)] + list(ALIGN_REGS.items()):
        script.read(addr, label=(tag, name))


def read_results(script, tag, chain, capture=True):
    if capture:
        read_memory(script, chain, MEM_Z, 3 * CAPTURE_BEATS, tag)
        read_memory(script, chain, MEM_Y, 3 * CAPTURE_BEATS, tag)
    read_memory(script, chain, MEM_ACC, 6 * ACC_ITEMS, tag)
    for memory in (MEM_CURRENT, MEM_PREVIOUS, MEM_PENDING):
        read_memory(script, chain, memory, 2 * am.COLUMNS, tag)
    read_memory(script, chain, MEM_SOLUTION, 2 * SOLUTION_ITEMS, tag)


def configure(script):
    loop.setup_chains(script)
    script.write(REG_ALIGN_RATIO, ALIGN_RATIO)
    script.write(REG_LOADING, LOADING)


def base_script():
    script = loop.Script()
    configure(script)
    return script


# Read-back decoding

def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def join_words(words, per_item):
    return [sum(int(w) << (32 * k) for k, w in enumerate(words[i:i + per_item]))
            for i in range(0, len(words), per_item)]


def decode_samples(items, width, stride):
    """Three lanes per word, I below Q, as one complex array in sample order."""
    out = []
    for item in items:
        for lane in range(3):
            field = item >> (stride * lane)
            out.append(complex(signed(field, width), signed(field >> (stride // 2), width)))
    return np.array(out)


def z_samples(words):
    return decode_samples(join_words(words, 3), 16, 32)


def y_samples(words):
    return decode_samples(join_words(words, 3), 14, 28)


def coefficient_words(coef):
    """Coefficient memory words, I then Q of every column."""
    coef_i, coef_q = am.parts(coef)
    return [int(v) & 0xFFFFFFFF for pair in zip(coef_i, coef_q) for v in pair]


def coefficient_values(words):
    return np.array([complex(signed(words[2 * k], 32), signed(words[2 * k + 1], 32))
                     for k in range(am.COLUMNS)])


def decode(words):
    """Memories of one iteration from their read-back words."""
    result = {}
    if MEM_Z in words:
        result["z"] = z_samples(words[MEM_Z])
        result["y"] = y_samples(words[MEM_Y])
    acc = join_words(words[MEM_ACC], 6)
    acc = [(signed(v, 96), signed(v >> 96, 96)) for v in acc]
    A = np.zeros((am.COLUMNS, am.COLUMNS), complex)
    address = 0
    for i in range(am.COLUMNS):
        for j in range(i, am.COLUMNS):
            A[i, j] = complex(*acc[address])
            A[j, i] = np.conj(A[i, j])
            address += 1
    result["A_upper"] = acc[:ADDR_B]
    result["A"] = A
    result["b"] = np.array([complex(*acc[ADDR_B + i]) for i in range(am.COLUMNS)])
    result["Ee"], result["Ez"] = acc[ADDR_EE], acc[ADDR_EZ]
    for name, memory in (("current", MEM_CURRENT), ("previous", MEM_PREVIOUS),
                         ("pending", MEM_PENDING)):
        result[name] = coefficient_values(words[memory])

    # Solution entries: 28-bit I and Q mantissas and a 6-bit exponent
    solution = []
    for item in join_words(words[MEM_SOLUTION], 2):
        solution.append((signed(item, 28), signed(item >> 28, 28), (item >> 56) & 63))
    result["solution"] = solution
    return result


def solution_value(entry):
    return complex(entry[0] * 2.0 ** -entry[2], entry[1] * 2.0 ** -entry[2])


def pending_exact(c, mant, exponent, mu):
    """floor(c - mu mant 2^-(E+1) + 1/2) in integers, saturated to 18 bits."""
    num = c * (1 << (exponent + 1)) - mu * mant + (1 << exponent)
    return int(np.clip(num >> (exponent + 1), -(1 << 17), (1 << 17) - 1))


def collect(script, folder):
    """Labelled reads and waits of the log, grouped by tag."""
    log = loop.read_log(folder)
    reads = [entry for entry in log if entry[3] is None]
    waits = [entry for entry in log if entry[3] is not None]
    groups = {}
    for label, (cycle, _, data, _) in zip(script.labels, reads):
        if label is None:
            continue
        group = groups.setdefault(label[0], {"words": {}, "regs": {}, "cycles": {}})
        if len(label) == 3:
            group["words"].setdefault(label[1], []).append(data)
        else:
            group["regs"][label[1]] = data
            group["cycles"][label[1]] = cycle
    for label, (cycle, _, data, _) in zip(script.wait_labels, waits):
        if label is not None:
            groups.setdefault(label[0], {"words": {}, "regs": {}, "cycles": {}})
            groups[label[0]]["cycles"][label[1]] = cycle
            groups[label[0]]["regs"].setdefault(label[1], data)
    complete = len(reads) == len(script.labels) and len(waits) == len(script.wait_labels)
    return groups, complete


# Model of one capture

def model_alignment(z, y, words, ratio=ALIGN_RATIO):
    """Model delay search on the buffers, and the fit through the alignment values read back."""
    regs = {name: signed(words[name], 32) for name in ALIGN_REGS}

    R = am.xcorr(*am.envelopes(z, y))
    _, _, d_int, mu, fail = am.peak_and_fraction(R, ratio)
    h_float, h_round = am.farrow_coefs(mu)
    h_read = np.array([regs[f"farrow{k}"] for k in range(4)], np.int64)
    dut_int = regs["align_delay"] & 0xFF
    dut_mu = (regs["align_delay"] >> 16) & 0xFFFF

    y1 = am.farrow(y, dut_int, h_read)
    G, d = am.gain_dc(z, y1)
    G_read = complex(regs["gain_i"], regs["gain_q"]) / 2 ** 16
    d_read = complex(regs["dc_i"], regs["dc_q"])
    W_read = complex(regs["recip_i"], regs["recip_q"])
    S_read = regs["recip_shift"]
    return dict(regs=regs, fail=fail, d_int=d_int, mu=mu, h_round=h_round, h_read=h_read,
                dut_int=dut_int, dut_mu=dut_mu, y1=y1, G=G, d=d, G_read=G_read, d_read=d_read,
                W_read=W_read, S_read=S_read)


def model_capture(group, taps):
    """Model values from the read-back buffers, alignment values and coefficients."""
    data = decode(group["words"])
    z = data["z"]
    m = model_alignment(z, data["y"], group["regs"])

    ytilde = am.reader(m["y1"], m["d_read"], m["W_read"], m["S_read"])
    u = am.basis(ytilde, taps)
    A, b, Ee, Ez = am.accumulate(u, z, data["current"], taps=taps)
    m.update(data=data, A=A, b=b, Ee=Ee, Ez=Ez)
    return m


def check_coefficients(check, name, words, coef):
    want = coefficient_words(coef)
    wrong = [k for k, (g, w) in enumerate(zip(words, want)) if g != w]
    check(name, len(words) == len(want) and not wrong,
          f"{len(wrong)} of {len(want)} words differ" if wrong else "")


def first_difference(got, want):
    got, want = np.asarray(got), np.asarray(want)
    wrong = np.argwhere(got != want)
    if len(wrong) == 0:
        return ""
    index = tuple(wrong[0])
    return f"{len(wrong)} differ, first {index}: got {got[index]}, want {want[index]}"


def check_alignment(check, name, m, receiver=ORX_REGISTERS + ORX_DELAY + ORX_FRAC):
    check(f"{name}/align_pass", not m["fail"], "model alignment fails" if m["fail"] else "")
    check(f"{name}/align_delay", (m["dut_int"], m["dut_mu"]) == (m["d_int"], m["mu"]),
          f"got D_int {m['dut_int']} mu {m['dut_mu']}, want {m['d_int']} {m['mu']}")
    check(f"{name}/farrow", np.array_equal(m["h_read"], m["h_round"]),
          f"got {m['h_read'].tolist()}, want {m['h_round'].tolist()}")

    delay = m["dut_int"] + m["dut_mu"] / 2 ** 16
    check(f"{name}/receiver_delay", m["dut_int"] == int(receiver)
          and abs(delay - receiver) <= DELAY_TOLERANCE, f"{delay:.4f} samples, set {receiver:.2f}")

    # A failed model alignment leaves no fit to compare with
    if m["G"] == 0:
        check(f"{name}/gain", False, "the model fit has no gain")
        return
    error = abs(m["G_read"] - m["G"]) / abs(m["G"])
    check(f"{name}/gain", error < 2 ** -12, f"relative error 2^{math.log2(max(error, 1e-30)):.1f}")
    d_error = max(abs(m["d_read"].real - m["d"].real), abs(m["d_read"].imag - m["d"].imag))
    check(f"{name}/dc", d_error <= max(2 ** -12 * abs(m["d"]), 1.0),
          f"got {m['d_read']}, fit {m['d']:.3f}")
    recip = m["W_read"] * 2.0 ** -m["S_read"]
    error = abs(recip * m["G"] - 1)
    larger = max(abs(m["W_read"].real), abs(m["W_read"].imag))
    check(f"{name}/recip", error < 2 ** -12 and 2 ** 15 <= larger < 2 ** 16,
          f"W {m['W_read']} S {m['S_read']}, relative error 2^{math.log2(max(error, 1e-30)):.1f}")


def check_accumulators(check, name, m):
    data = m["data"]
    check(f"{name}/A", np.array_equal(data["A"], m["A"]), first_difference(data["A"], m["A"]))
    check(f"{name}/b", np.array_equal(data["b"], m["b"]), first_difference(data["b"], m["b"]))
    check(f"{name}/Ee_Ez", (data["Ee"], data["Ez"]) == ((m["Ee"], 0), (m["Ez"], 0)),
          f"got {data['Ee']} {data['Ez']}, want {m['Ee']} {m['Ez']}")


# Cases

ROTATIONS = (0, 5)


def accumulators_script():
    script = base_script()
    prepare_chain(script, 0, RESET_TAPS, 0, coefficients(RESET_TAPS, 1))
    first = (script.cycle + 4096) & ~15
    for index, rotation in enumerate(ROTATIONS):
        run_iteration(script, f"rot{rotation}", 0, rotation, refine=0,
                      start_at=first + index * ROTATION_SPACING)
        read_results(script, f"rot{rotation}", 0)
    return script



def check_accumulators_case(groups, check, folder):
    results = {}
    for rotation in ROTATIONS:
        name = f"rot{rotation}"
        m = model_capture(groups[name], RESET_TAPS)
        results[rotation] = m
        check_alignment(check, name, m)
        check_accumulators(check, name, m)

    # The bench repeats the stimulus and the receiver is quiet, so the captures should match
    first = results[ROTATIONS[0]]["data"]
    for rotation in ROTATIONS[1:]:
        other = results[rotation]["data"]
        same = np.array_equal(first["z"], other["z"]) and np.array_equal(first["y"], other["y"])
        check(f"rot{rotation}/same_capture", same,
              "captures differ, rotation not compared" if not same else "")
        if same:
            check(f"rot{rotation}/same_A_b", np.array_equal(first["A"], other["A"])
                  and np.array_equal(first["b"], other["b"])
                  and (first["Ee"], first["Ez"]) == (other["Ee"], other["Ez"]),
                  first_difference(other["A"], first["A"]) or first_difference(other["b"], first["b"]))


MU = 20000
REFINE_STEPS = 12


# Two data taps, orders 0 to 2, the other tables masked: conditioned well enough
# for the refinement target, which the reset tap set is not
SOLVE_TAPS = taps_word([(0, 0), (1, 0)] + [(0, 0)] * 6)
SOLVE_RUNS = (("reset_taps", 0, RESET_TAPS), ("two_taps", 2, SOLVE_TAPS))
KAPPA_REFINED = 1e6


def solution_script():
    script = base_script()
    script.write(REG_MU, MU)
    # The refinement target is stated for A alone, so the refined loading is zero here
    script.write(REG_REFINED_LOADING, 0)
    for tag, chain, taps in SOLVE_RUNS:
        prepare_chain(script, chain, taps, 0, coefficients(taps, 2))
    for tag, chain, taps in SOLVE_RUNS:
        run_iteration(script, tag, chain, refine=REFINE_STEPS)
        read_results(script, tag, chain)
    return script


def rel_err(got, want):
    return np.linalg.norm(got - want) / np.linalg.norm(want)


def check_solution(check, name, group, taps):
    m = model_capture(group, taps)
    check_accumulators(check, name, m)
    data = m["data"]
    A, b = data["A"], data["b"]
    solution = data["solution"]
    dc = np.array([solution_value(entry) for entry in solution[:am.COLUMNS]])
    x0 = np.array([solution_value(entry) for entry in solution[am.COLUMNS:2 * am.COLUMNS]])

    scale = am.diagonal_scale(A)
    scaled = scale[:, None] * A * scale[None, :]
    kappa = np.linalg.cond(scaled + LOADING * 2.0 ** -15 * np.eye(am.COLUMNS))
    error = rel_err(x0, am.solve_reference(A, b, LOADING))
    check(f"{name}/first_solve", error <= kappa * 2 ** -15,
          f"error 2^{math.log2(error):.1f}, kappa {kappa:.3g}, limit 2^{math.log2(kappa * 2 ** -15):.1f}")

    # The refinement target holds up to kappa 1e6 only, beyond it the figure is reported
    unloaded = scipy.linalg.solve(A, b, assume_a="her")
    kappa_unloaded = np.linalg.cond(scaled)
    refined_db = 20 * math.log10(rel_err(dc, unloaded))
    detail = f"{refined_db:.1f} dB against unloaded float64, kappa {kappa_unloaded:.3g}"
    applies = kappa_unloaded <= KAPPA_REFINED
    if applies:
        check(f"{name}/refined", refined_db <= -60.0, detail)
    else:
        print(f"  info {name}/refined {detail}, above the kappa of the target")

    want = min(rel_err(x0, dc), (2 ** 16 - 1) / 2 ** 16) * 2 ** 16
    got = group["regs"]["unrefined"] & 0xFFFF
    check(f"{name}/unrefined_err", abs(got - want) <= max(2.0, 0.002 * want),
          f"got {got}, want {want:.1f}")

    c = data["current"]
    pending = np.array([complex(pending_exact(int(c[j].real), entry[0], entry[2], MU),
                                pending_exact(int(c[j].imag), entry[1], entry[2], MU))
                        for j, entry in enumerate(solution[:am.COLUMNS])])
    check(f"{name}/pending", np.array_equal(data["pending"], pending),
          first_difference(data["pending"], pending))
    model_pending = am.pending_coefs(c, dc, MU)
    check(f"{name}/pending_model", np.array_equal(pending, model_pending),
          first_difference(pending, model_pending))
    return applies


def check_solution_case(groups, check, folder):
    for tag, _, taps in SOLVE_RUNS:
        refined = check_solution(check, tag, groups[tag], taps)
    check(f"{tag}/refined_applies", refined, "" if refined else "capture too ill-conditioned for the target")


def time_script():
    script = base_script()
    # irq rises with ITER_DONE, which gives the cycle in which the iteration ended
    script.write(sm.REG_IRQ_ENABLE, ITER_DONE)
    prepare_chain(script, 0, RESET_TAPS, 0, coefficients(RESET_TAPS, 3))
    run_iteration(script, "time", 0, refine=REFINE_STEPS, stop=False)
    read_results(script, "time", 0, capture=False)
    return script


def irq_changes(folder):
    with open(os.path.join(folder, "irq.txt")) as handle:
        return [tuple(int(field) for field in line.split()) for line in handle]


def check_time_case(groups, check, folder):
    group = groups["time"]
    regs = group["regs"]
    irq = regs["irq"]
    check("time/iter_done", irq & ITER_DONE and not irq & ENGINE_FAILS, loop.irq_names(irq))
    cycles = regs["iter_cycles"]
    check("time/budget", 0 < cycles <= ITER_BUDGET, f"ITER_CYCLES {cycles}")

    # The event is seen within one poll interval, and start and select are a few cycles apart
    seen = group["cycles"]["event"] - (group["cycles"]["start"] + 2)
    check("time/elapsed", seen - 16 - 256 <= cycles <= seen, f"ITER_CYCLES {cycles}, seen {seen}")

    # Select begins the cycle after the start write's access phase, three cycles after the
    # setup phase of the BEAT_COUNT read, and ITER_DONE is seen from the cycle after the
    # last busy cycle. Counted are the first select cycle to the last decide cycle.
    select = group["regs"]["start"] + 4
    rises = [cycle for cycle, level in irq_changes(folder) if level == 1 and cycle > select]
    finish = rises[0] - 2 if rises else None
    check("time/exact", finish is not None and cycles == finish - select + 1,
          f"ITER_CYCLES {cycles}, select from cycle {select}, last decide cycle {finish}")

    data = decode(group["words"])
    if irq & ROLLBACK:
        check("time/restored", np.array_equal(data["current"], data["previous"]), "rollback")
    else:
        check("time/kept", np.array_equal(data["current"], data["pending"]), "kept")


TAP_CHAIN = 1
TAP_SHIFT = 1


def tap_sets_script():
    script = base_script()
    prepare_chain(script, TAP_CHAIN, TAP_SET, TAP_SHIFT, coefficients(TAP_SET, 4))
    run_iteration(script, "taps", TAP_CHAIN, refine=0)
    read_results(script, "taps", TAP_CHAIN)
    return script


def check_tap_sets_case(groups, check, folder):
    m = model_capture(groups["taps"], TAP_SET)
    check_alignment(check, "taps", m)
    check_accumulators(check, "taps", m)

    # Masked table straight from the read-back values
    data = m["data"]
    masked = am.masked_columns(TAP_SET)
    A, b = data["A"], data["b"]
    off = A[masked][:, ~masked]
    diag = np.diag(A)[masked]
    inner = A[np.ix_(masked, masked)] - np.diag(diag)
    ok = (not off.any() and not inner.any() and np.all(diag == 7680 * 2 ** 30)
          and not b[masked].any() and masked.sum() == 3)
    check("taps/masked_table", ok, f"diagonal {diag.real.tolist()}")


def chain_tables(coef, taps, shift):
    _, _, gain, slope = am.tablegen(coef, taps, shift, sm.RST_GAIN_LIMIT)
    return np.stack(am.parts(gain), axis=-1), np.stack(am.parts(slope), axis=-1)


def align_to_beat(script, beat, label, timeout=2 * ROTATION_SPACING):
    """Wait for BEAT_COUNT to reach beat, a multiple of 16, and return the cycle offset.

    The access that matches is in cycle beat + 16, so from here on a command
    at script cycle s runs in cycle s + offset, up to the next wait.
    """
    script.at((script.cycle + 15) & ~15)
    matched = script.cycle
    script.wait(sm.REG_BEAT_COUNT, 0xFFFFFFF0, beat, timeout, label=label)
    return beat + 16 - matched


def periodic_actuator(x, gains, slopes, taps=RESET_TAPS, shift=0):
    """Actuator output of one stimulus period, the memory taps wrapping round the period."""
    flat = x.reshape(-1, 2)
    samples = np.concatenate([flat[-3:], flat])
    n = len(samples)
    banks = [(gains, slopes, np.ones((8, 64), bool))]
    z, _ = sm.actuator(samples, np.full(n, shift), np.full(n, taps), np.zeros(n, np.int64),
                       banks, np.ones(n, bool))
    return z[3:].reshape(-1, 3, 2)


def capture_beats(words):
    """Capture buffer words as (beats, 3, 2) integer I and Q."""
    samples = z_samples(words)
    return np.stack([samples.real, samples.imag], axis=-1).astype(np.int64).reshape(-1, 3, 2)


def find_run(sequence, run):
    """Offsets into the periodic sequence of the first beat of run, with the beats that match."""
    period = len(sequence)
    starts = np.nonzero(np.all(sequence == run[0], axis=(1, 2)))[0]
    result = []
    for start in starts:
        window = sequence[(start + np.arange(len(run))) % period]
        result.append((int(start), int(np.all(window == run, axis=(1, 2)).sum())))
    return result


# Verify capture of the actuator input

VERIFY_CHAIN = 0
VERIFY_BEATS = 1454


def verify_coefficients():
    # Gain expansion on table 0 and a memory term on table 1, so z is well away from x
    coef = coefficients(RESET_TAPS, 5)
    coef[1] = 1500 - 400j
    coef[4] = 900 + 300j
    return coef


# Cycles into verify before at which the stop is written, well inside the try
VERIFY_STOP_INTO = 200


def verify_script():
    script = base_script()
    prepare_chain(script, VERIFY_CHAIN, RESET_TAPS, 0, verify_coefficients())
    script.write(REG_REFINE, 0)
    script.write(loop.REG_SEQ_CTRL, SEQ_SINGLE | (VERIFY_CHAIN << 4))
    script.write(sm.REG_IRQ_STATUS, 0xFFFFFFFF)
    script.write(loop.REG_SEQ_CMD, loop.SEQ_START)

    # A stop once the verify try runs takes effect at the end of verify before, ahead of
    # the commit. One written in the quiet wait before the try would end it at once.
    script.wait(loop.REG_SEQ_STATUS, 0xF, SEQ_STEP_VERIFY_BEFORE, ITER_TIMEOUT,
                label=("verify", "verify_before"))
    script.at(script.cycle + VERIFY_STOP_INTO)
    script.write(loop.REG_SEQ_CMD, loop.SEQ_STOP)
    script.read(loop.REG_SEQ_STATUS, label=("verify", "stopping"))
    script.wait(loop.REG_SEQ_STATUS, loop.SEQ_BUSY, 0, IDLE_TIMEOUT, label=("verify", "idle"))
    script.read(sm.REG_IRQ_STATUS, label=("verify", "irq"))
    script.read(loop.REG_SEQ_STATUS, label=("verify", "status"))
    script.read(sm.chain_addr(VERIFY_CHAIN, sm.REG_ACT_STATUS), label=("verify", "act_status"))
    read_memory(script, VERIFY_CHAIN, MEM_Z, 3 * VERIFY_BEATS, "verify")
    return script


def check_verify_case(groups, check, folder):
    group = groups["verify"]
    regs = group["regs"]
    check("verify/reached_verify_before", regs["verify_before"] & 0xF == SEQ_STEP_VERIFY_BEFORE,
          f"SEQ_STATUS {regs['verify_before']:08x}")
    check("verify/stop_pending", regs["stopping"] & SEQ_STOP_PENDING and
          regs["stopping"] & 0xF == SEQ_STEP_VERIFY_BEFORE, f"SEQ_STATUS {regs['stopping']:08x}")
    irq = regs["irq"]
    check("verify/no_engine_failure", not irq & ENGINE_FAILS, f"IRQ_STATUS {irq:08x}")
    check("verify/tables_kept", regs["act_status"] & 1 == 1,
          f"ACT_STATUS {regs['act_status']:x}, the stop came before the commit")

    beats, _ = loop.stimulus(VERIFY_CHAIN)
    x = loop.model_drive(beats)
    z = periodic_actuator(x, *chain_tables(verify_coefficients(), RESET_TAPS, 0))
    captured = capture_beats(group["words"][MEM_Z])
    check("verify/capture_length", len(captured) == VERIFY_BEATS, f"{len(captured)} beats read")

    runs = find_run(x, captured)
    start, matched = max(runs, key=lambda run: run[1]) if runs else (None, 0)
    print(f"  capture against model x: {matched} of {VERIFY_BEATS} beats match"
          + (f" from stimulus beat {start}" if runs else ", first beat not found"))
    check("verify/capture_is_x", matched == VERIFY_BEATS, f"{matched} of {VERIFY_BEATS}")
    if start is None:
        return

    window = (start + np.arange(VERIFY_BEATS)) % loop.PERIOD
    against_z = int(np.all(z[window] == captured, axis=(1, 2)).sum())
    distinct = int(np.any(z[window] != x[window], axis=(1, 2)).sum())
    print(f"  capture against model z at the same beats: {against_z} of {VERIFY_BEATS} match, "
          f"x and z differ on {distinct} beats")
    check("verify/x_differs_from_z", distinct >= VERIFY_BEATS * 9 // 10,
          f"{distinct} of {VERIFY_BEATS} beats")
    check("verify/capture_is_not_z", against_z < VERIFY_BEATS // 10, f"{against_z} match z")
    best_z = max((run[1] for run in find_run(z, captured)), default=0)
    check("verify/z_nowhere", best_z < VERIFY_BEATS, f"best run against z {best_z} beats")

    source = beats[window]
    print(f"  capture against the input beats: "
          f"{int(np.all(source == captured, axis=(1, 2)).sum())} of {VERIFY_BEATS} match")


# Software commit during the capture

HOLD_CHAIN = 1
HOLD_START = loop.PERIOD + 4096
HOLD_COMMIT_AT = 1536
HOLD_AHEAD = 300
HOLD_LANE = 1
HOLD_DUMP = 8192
HOLD_SEEDS = (6, 7)


def hold_coefficients():
    first = coefficients(RESET_TAPS, HOLD_SEEDS[0])
    second = coefficients(RESET_TAPS, HOLD_SEEDS[1])
    second[1] = 1500 - 400j
    return first, second


def hold_script():
    script = base_script()

    # Old tables active, new ones in the shadow bank
    old, new = hold_coefficients()
    prepare_chain(script, HOLD_CHAIN, RESET_TAPS, 0, old)
    loop.load_tables(script, HOLD_CHAIN, *chain_tables(new, RESET_TAPS, 0))
    status = sm.chain_addr(HOLD_CHAIN, sm.REG_ACT_STATUS)
    script.read(status, label=("hold", "before"))

    # The CFR has settled by the second stimulus period
    script.write(REG_REFINE, 0)
    script.write(loop.REG_SEQ_CTRL, SEQ_SINGLE | (HOLD_CHAIN << 4))
    script.write(sm.REG_IRQ_STATUS, 0xFFFFFFFF)
    align_to_beat(script, HOLD_START, ("hold", "start"))
    script.write(loop.REG_SEQ_CMD, loop.SEQ_START)
    # The dump goes one cycle ahead of the next access, or the bench skips its setup phase
    script.cmds.append(("DUMP", script.cycle - 1, HOLD_DUMP, 1 << HOLD_CHAIN))
    script.wait(loop.REG_SEQ_STATUS, 0xF, SEQ_STEP_CAPTURE, 2 * HOLD_COMMIT_AT,
                label=("hold", "capture"))

    # Back on a known cycle inside the capture, then a commit point a few hundred beats ahead
    commit_beat = HOLD_START + HOLD_COMMIT_AT
    offset = align_to_beat(script, commit_beat, ("hold", "commit"), 2 * HOLD_COMMIT_AT)
    point = commit_beat + HOLD_AHEAD
    script.write(sm.chain_addr(HOLD_CHAIN, sm.REG_COMMIT_BEAT), point)
    script.write(sm.chain_addr(HOLD_CHAIN, sm.REG_COMMIT), HOLD_LANE)
    script.read(status, label=("hold", "requested"))
    script.read(loop.REG_SEQ_STATUS, label=("hold", "requested_step"))

    # Past the point, so a commit that was not held has swapped by now
    script.at(point + 100 - offset)
    script.read(sm.REG_BEAT_COUNT, label=("hold", "held_beat"))
    script.read(status, label=("hold", "held"))
    script.read(loop.REG_SEQ_STATUS, label=("hold", "held_step"))

    script.wait(status, 0x2, 0, 4 * CAPTURE_BEATS, label=("hold", "released"))
    script.read(status, label=("hold", "after"))
    script.read(loop.REG_SEQ_STATUS, label=("hold", "after_step"))
    script.read(sm.REG_IRQ_STATUS, label=("hold", "after_irq"))

    # Generate owns the shadow bank, so a software commit is refused
    script.wait(loop.REG_SEQ_STATUS, 0xF, SEQ_STEP_GENERATE, STEP_TIMEOUT, label=("hold", "generate"))
    script.write(sm.chain_addr(HOLD_CHAIN, sm.REG_COMMIT), 0, err=True)
    script.read(status, label=("hold", "refused"))
    script.read(loop.REG_SEQ_STATUS, label=("hold", "refused_step"))
    script.at(script.cycle + 64)
    script.read(status, label=("hold", "refused_late"))

    script.write(loop.REG_SEQ_CMD, loop.SEQ_STOP)
    script.wait(loop.REG_SEQ_STATUS, loop.SEQ_BUSY, 0, IDLE_TIMEOUT, label=("hold", "idle"))
    script.read(sm.REG_IRQ_STATUS, label=("hold", "irq"))
    read_memory(script, HOLD_CHAIN, MEM_Z, 3 * CAPTURE_BEATS, "hold")
    return script


def check_hold_case(groups, check, folder):
    group = groups["hold"]
    regs, cycles = group["regs"], group["cycles"]
    commit_beat = HOLD_START + HOLD_COMMIT_AT
    point = commit_beat + HOLD_AHEAD

    check("hold/banks_loaded", regs["before"] & 0xF == 0xD, f"ACT_STATUS {regs['before']:x}")
    check("hold/timing", regs["held_beat"] == point + 99 and cycles["commit"] == commit_beat + 16,
          f"BEAT_COUNT {regs['held_beat']}, aligned in cycle {cycles['commit']}")
    old_bank = regs["before"] & 1

    # Pending and held while the capture runs
    for name in ("requested", "held"):
        status, step = regs[name], regs[f"{name}_step"]
        check(f"hold/{name}_pending", status & 0x3 == 0x2 | old_bank and step & 0xF == SEQ_STEP_CAPTURE,
              f"ACT_STATUS {status:x}, SEQ_STATUS {step:08x}")
    check("hold/released", regs["released"] & 0x3 == 1 - old_bank and regs["after"] & 1 == 1 - old_bank,
          f"ACT_STATUS {regs['after']:x} in cycle {cycles['released']}")
    late = 1 << (sm.IRQ_LATE_COMMIT + HOLD_CHAIN)
    check("hold/late_commit", regs["after_irq"] & late, f"IRQ_STATUS {regs['after_irq']:08x}")

    # Refused in generate, and nothing changed
    check("hold/generate_step", regs["generate"] & 0xF == SEQ_STEP_GENERATE
          and regs["refused_step"] & 0xF == SEQ_STEP_GENERATE,
          f"SEQ_STATUS {regs['refused_step']:08x}")
    check("hold/refused_unchanged", all(regs[name] & 0x3 == 1 - old_bank
                                        for name in ("refused", "refused_late")),
          f"ACT_STATUS {regs['refused']:x} then {regs['refused_late']:x}")
    check("hold/no_engine_failure", not regs["irq"] & ENGINE_FAILS, f"IRQ_STATUS {regs['irq']:08x}")

    # Where the capture sits in the dump of the DAC beats
    windows = loop.read_dumps(folder)
    check("hold/dump_window", len(windows) == 1 and windows[0]["complete"])
    if not windows or not windows[0]["complete"]:
        return
    window = windows[0]
    valid, dac, _ = window["chains"][HOLD_CHAIN]
    captured = capture_beats(group["words"][MEM_Z])
    # The guard beat cannot match, so no run wraps round the end of the dump
    guard = np.full((1, 3, 2), 1 << 20)
    rows = [run for run in find_run(np.concatenate([dac, guard]), captured)
            if run[0] + len(captured) <= len(dac)]
    first_row, matched = max(rows, key=lambda run: run[1]) if rows else (None, 0)
    check("hold/capture_in_dump", matched == CAPTURE_BEATS and valid.all(),
          f"{matched} of {CAPTURE_BEATS} captured beats found in the dump")
    if first_row is None:
        return
    capture_end = window["start"] + first_row + CAPTURE_BEATS
    print(f"  capture on the DAC in cycles {window['start'] + first_row} to {capture_end - 1}, "
          f"commit written in cycle {commit_beat + 20} for beat {point}")

    # Every DAC sample from exactly one bank, the new one only after the capture
    beats, _ = loop.stimulus(HOLD_CHAIN)
    x = loop.model_drive(beats)
    old, new = hold_coefficients()
    index = (window["start"] + np.arange(len(dac)) - sm.DP_LAT) % loop.PERIOD
    z_old = periodic_actuator(x, *chain_tables(old, RESET_TAPS, 0))[index].reshape(-1, 2)
    z_new = periodic_actuator(x, *chain_tables(new, RESET_TAPS, 0))[index].reshape(-1, 2)
    got = dac.reshape(-1, 2)
    is_old = np.all(got == z_old, axis=1)
    is_new = np.all(got == z_new, axis=1)
    distinct = int(np.any(z_old != z_new, axis=1).sum())
    check("hold/banks_differ", distinct >= len(got) * 9 // 10, f"{distinct} of {len(got)} samples")

    swap = int(np.argmin(is_old)) if not is_old.all() else len(got)
    clean = is_old[:swap].all() and is_new[swap:].all() and swap < len(got)
    swap_cycle = window["start"] + swap // 3
    print(f"  old bank on {int(is_old.sum())} samples, new on {int(is_new.sum())}, "
          f"first new sample in cycle {swap_cycle} lane {swap % 3}")
    check("hold/one_swap", clean, f"first sample off the old bank {swap}, "
          f"{int((~is_new[swap:]).sum())} later samples off the new bank")
    check("hold/old_bank_through_capture", is_old[:3 * (first_row + CAPTURE_BEATS)].all(),
          f"{int((~is_old[:3 * (first_row + CAPTURE_BEATS)]).sum())} captured-window samples differ")
    check("hold/swap_after_capture", swap_cycle >= capture_end,
          f"{swap_cycle - capture_end} cycles after the capture window")

    # The pending flag clears from n + 4, where n is the beat name of the swap
    name = swap_cycle - (sm.DP_LAT - sm.ACT_NAME_OFS)
    check("hold/pending_clears", name + 4 <= cycles["released"] <= name + 4 + 16 + 2,
          f"swap beat {name}, clear seen in cycle {cycles['released']}")


CASES = {
    "adapt_accumulators": (accumulators_script, check_accumulators_case),
    "adapt_solution": (solution_script, check_solution_case),
    "adapt_time": (time_script, check_time_case),
    "adapt_tap_sets": (tap_sets_script, check_tap_sets_case),
    "verify_captures_x": (verify_script, check_verify_case),
    "commit_during_capture": (hold_script, check_hold_case),
}


# Run

# An analysis that trips over a missing or malformed read fails the case
ANALYSIS_ERRORS = (KeyError, ValueError, IndexError, OverflowError, OSError,
                   np.linalg.LinAlgError)


def run_script(binary, name, script, analyse, stimulus=loop.stimulus, plusargs=QUIET_RECEIVER,
               timeout=loop.SIM_TIMEOUT):
    """Run a labelled script and hand its reads to analyse(groups, check, folder)."""
    folder = loop.write_case(name, script, stimulus)
    verdict, elapsed = loop.simulate(binary, folder, name, plusargs, timeout)
    print(f"{name}: {verdict} ({elapsed:.0f} s)")
    check = loop.Checks()
    check("simulation", verdict.startswith("PASS"), verdict)
    groups, complete = collect(script, folder)
    check("read_log", complete, "" if complete else "reads missing from the log")
    if verdict.startswith("PASS") and complete:
        try:
            analyse(groups, check, folder)
        except ANALYSIS_ERRORS as error:
            check("analysis", False, f"{type(error).__name__}: {error}")
    return check.failed


def main(description, cases, run_case=None):
    """Command line of a suite, by default one whose cases are (script, checker[, stimulus])."""
    def run_listed(binary, name):
        make_script, checker, *stimulus = cases[name]
        return run_script(binary, name, make_script(), checker, *stimulus)

    parser = loop.case_arguments(argparse.ArgumentParser(description=description), cases)
    return loop.run_cases(loop.chosen(parser.parse_args(), cases), run_case or run_listed)


if __name__ == "__main__":
    sys.exit(main(__doc__, CASES))
