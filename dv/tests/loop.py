#!/usr/bin/env python3
"""Closed-loop cases: sbd_dpd between OFDM sources and the PA and receiver models."""
import argparse
import contextlib
import fcntl
import functools
import glob
import hashlib
import io
import json
import os
import shutil
import sys

import numpy as np

# Python resolves the links of a shadow tree (see coverage.py) when it imports this
# module, so run.py names the root it started the suite in
ROOT = os.environ.get("SBD_TEST_ROOT") or os.path.abspath(
    os.path.join(os.path.dirname(__file__), "..", ".."))
# SBD_LOOP_MACROS=1 (or --macros) builds the bench from the ASAP7 macro build of
# the RTL and the macro models, with its own folder for the binary and the cases
MACROS = bool(os.environ.get("SBD_LOOP_MACROS"))


def build_folder():
    return os.path.join(ROOT, "build", "loop_asap7" if MACROS else "loop")


BUILD = build_folder()
sys.path[:0] = [os.path.join(ROOT, "dv", "model"), os.path.join(ROOT, "dv", "tests")]

import sbd_aclr as sa  # noqa: E402
import sbd_model as sm  # noqa: E402
import sbd_pa as sp  # noqa: E402
import sbd_waveform as wf  # noqa: E402
import run  # noqa: E402
from cases_stream import Program, commit, load_pulse, load_tables, setup_cfr  # noqa: E402

CHAINS = sm.CHAINS
PERIOD = 65536
DRIVE_RMS = 0.32
THRESHOLD = 24576
CFR_WINDOW = 2
SEEDS = (3, 4, 5, 6)
BASELINE_TOLERANCE_DB = 0.5
ACLR_TARGET_DBC = -45.0
ITERATIONS_PER_CHAIN = 8
TARGET_ITERATIONS = 4
CONVERGED_FROM = 4 * CHAINS
ROLLBACKS_ALLOWED = 1
ITER_BUDGET = 250_000
ITER_TIMEOUT = 800_000
STOP_TIMEOUT = 300_000
SIM_TIMEOUT = 6 * 3600

# Adaptation engine registers
REG_SEQ_CTRL = 0x040
REG_SEQ_CMD = 0x044
REG_SEQ_STATUS = 0x048
REG_DISCARD = (0x080, 0x084, 0x088, 0x08C)
REG_ALIGN_DELAY = 0x090
REG_GAIN_I = 0x094
REG_GAIN_Q = 0x098
REG_ITER_CYCLES = 0x0C0
REG_UNREFINED_ERR = 0x0C4
REG_MEM_ADDR = 0x0D0
REG_MEM_DATA = 0x0D4
REG_GAIN_LIMIT = 0x34
MEM_CURRENT = 3
SEQ_CONTINUOUS = 2
SEQ_START, SEQ_STOP, SEQ_INIT = 1, 2, 4
INIT_CHAIN = 2
SHIFT_CHAIN = 3
SEQ_BUSY = 1 << 8
IRQ_ENGINE = 0x1F << 16
IRQ_NAMES = ("ITER_DONE", "ROLLBACK", "SKIPPED", "PIVOT_FAIL", "ALIGN_FAIL")

# Reads of values not known in advance are logged, not compared
ANY = 0


class Script(Program):
    """APB program with the extra commands of tb_loop, and labels for the analysis."""

    def __init__(self):
        super().__init__()
        self.waits = 0
        self.labels = []
        self.wait_labels = []
        self.dump_tags = []
        self.any_labels = []
        self.refused = set()

    def write(self, addr, data, err=False):
        if err:
            self.refused.add(len(self.cmds))
        super().write(addr, data)

    def write_any(self, addr, data, label):
        """A write whose pslverr the bench logs to answers.txt rather than compares."""
        self.cmds.append(("WANY", self.cycle, addr, data & 0xFFFFFFFF))
        self.any_labels.append(label)
        self.cycle += 2

    def read(self, addr, mask=ANY, value=0, label=None, err=False):
        if err:
            self.refused.add(len(self.cmds))
        self.cmds.append(("R", self.cycle, addr, value, mask))
        self.labels.append(label)
        self.cycle += 2

    def wait(self, addr, mask, value, timeout, not_equal=False, label=None):
        self.cmds.append(("WAITNZ" if not_equal else "WAIT", self.cycle, addr, mask, value, timeout))
        self.wait_labels.append(label)
        self.waits += timeout
        self.cycle += 2

    def dump(self, length, chains=0xF, tag=None):
        self.cmds.append(("DUMP", self.cycle, length, chains))
        self.dump_tags.append(tag)
        self.cycle += length

    def reset(self, length):
        self.cmds.append(("RST", self.cycle, length))
        self.cycle += length + 1

    def text(self):
        lines = []
        for index, command in enumerate(self.cmds):
            kind, cycle = command[0], command[1]
            err = int(index in self.refused)
            if kind == "W":
                lines.append(f"W {cycle} {command[2]:04x} {command[3] & 0xFFFFFFFF:08x} f {err}")
            elif kind == "R":
                lines.append(f"R {cycle} {command[2]:04x} {command[3]:08x} {command[4]:08x} {err}")
            elif kind == "WAIT":
                lines.append(f"WAIT {cycle} {command[2]:04x} {command[3]:08x} {command[4]:08x} "
                             f"{command[5]}")
            elif kind == "WAITNZ":
                lines.append(f"WAITNZ {cycle} {command[2]:04x} {command[3]:08x} {command[5]}")
            elif kind == "WANY":
                lines.append(f"WANY {cycle} {command[2]:04x} {command[3]:08x} f")
            elif kind == "RST":
                lines.append(f"RST {cycle} {command[2]}")
            else:
                lines.append(f"DUMP {cycle} {command[2]} {command[3]:x}")
        return "\n".join(lines) + "\n"


# Stimulus and script

def stimulus(chain, tdd=None):
    """One period of the clean drive signal of a chain, as beats, and tvalid."""
    valid = np.ones(PERIOD, bool)
    if tdd:
        period, on = tdd
        valid = np.arange(PERIOD) % period < on
    return drive_beats(chain).astype(np.int64), valid


@functools.cache
def drive_beats(chain):
    """The OFDM drive of a chain, made by the first suite of a test run that needs it.

    It takes about a second a chain, and every closed-loop case needs all
    four, so the beats are kept in the build folder for one test run (one
    process group) and in memory for the rest of the process.
    """
    key = json.dumps([os.getpgid(0), SEEDS[chain], DRIVE_RMS, PERIOD])
    folder = os.path.join(BUILD, "stimulus")
    os.makedirs(folder, exist_ok=True)
    path = os.path.join(folder, f"drive{chain}.npz")
    with open(os.path.join(folder, f"drive{chain}.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if os.path.exists(path):
            with np.load(path) as saved:
                if str(saved["key"]) == key:
                    return saved["beats"]
        iq = wf.ofdm_2x100(3 * PERIOD, rms=DRIVE_RMS, seed=SEEDS[chain], filtered=True)
        beats = wf.to_beats(iq).astype(np.int16)
        with open(path + ".part", "wb") as handle:
            np.savez(handle, key=key, beats=beats)
        os.replace(path + ".part", path)
    return beats


def write_stimulus(folder, chain, beats, valid):
    """The stimulus file of a chain, copied from a file of the same content when there is one."""
    beats = np.asarray(beats, np.int64)
    valid = np.asarray(valid, bool)
    digest = hashlib.sha1(beats.tobytes() + valid.tobytes()).hexdigest()
    made = os.path.join(BUILD, "stimulus", f"{digest}.hex")
    if not os.path.exists(made):
        os.makedirs(os.path.dirname(made), exist_ok=True)
        words = (beats[..., 1] & 0xFFFF) << 16 | (beats[..., 0] & 0xFFFF)
        with open(f"{made}.{os.getpid()}", "w") as handle:
            for v, (w0, w1, w2) in zip(valid.tolist(), words.tolist()):
                handle.write(f"{int(v)} {w2:08x}{w1:08x}{w0:08x}\n")
        os.replace(f"{made}.{os.getpid()}", made)
    shutil.copyfile(made, os.path.join(folder, f"stim{chain}.hex"))


def setup_chains(script):
    pulse = wf.cfr_pulse()
    script.read(sm.REG_ID, 0xFFFFFFFF, sm.BLOCK_ID)
    for chain in range(CHAINS):
        load_pulse(script, chain, pulse)
        setup_cfr(script, chain, THRESHOLD, THRESHOLD, CFR_WINDOW)


def steady_window(script):
    """Dump one stimulus period of every chain once the CFR has settled."""
    script.at(PERIOD + sm.DP_LAT)
    script.dump(PERIOD)


def closing_reads(script):
    for chain in range(CHAINS):
        for offset in (sm.REG_CFR_DROP1, sm.REG_CFR_DROP2, sm.REG_CFR_RESID, sm.REG_ACT_CTRL,
                       sm.REG_ACT_STATUS):
            script.read(sm.chain_addr(chain, offset))
    script.read(sm.REG_IRQ_STATUS)


def baseline_script():
    script = Script()
    setup_chains(script)
    steady_window(script)
    closing_reads(script)
    return script


def load_both_banks(script, chain, gains, slopes):
    """Tables into the shadow bank, a swap, then the same tables into the other bank."""
    load_tables(script, chain, gains, slopes)
    commit(script, chain, 0)
    script.wait(sm.chain_addr(chain, sm.REG_ACT_STATUS), 0x2, 0, 2000)
    load_tables(script, chain, gains, slopes)


def identity_coefficients(script, chain):
    script.write(REG_MEM_ADDR, (chain << 20) | (MEM_CURRENT << 16))
    for column in range(24):
        script.write(REG_MEM_DATA, 16384 if column == 0 else 0)
        script.write(REG_MEM_DATA, 0)


def stop_and_dump(script):
    script.write(REG_SEQ_CMD, SEQ_STOP)
    script.wait(REG_SEQ_STATUS, SEQ_BUSY, 0, STOP_TIMEOUT)
    script.at(script.cycle + 2 * sm.DP_LAT)
    script.dump(PERIOD)


def adapt_script():
    script = Script()
    setup_chains(script)

    # Chain 3 runs with index shift 1, set while it is still in bypass
    script.write(sm.chain_addr(SHIFT_CHAIN, sm.REG_ACT_CTRL), 0x1 | (1 << 4))

    # Identity tables in both banks, matching current coefficients, then bypass
    # off. Chain 2 gets its tables from the engine's initialise command instead.
    gains, slopes = wf.identity_tables()
    for chain in range(CHAINS):
        identity_coefficients(script, chain)
        if chain == INIT_CHAIN:
            script.write(REG_SEQ_CTRL, chain << 4)
            script.write(REG_SEQ_CMD, SEQ_INIT)
            script.wait(REG_SEQ_STATUS, SEQ_BUSY, 0, STOP_TIMEOUT)
            script.read(sm.chain_addr(chain, sm.REG_ACT_STATUS), 0xE, 0xC)
            script.read(sm.chain_addr(chain, sm.REG_ACT_CTRL), 0x1, 0x0)
            continue
        load_both_banks(script, chain, gains, slopes)
        script.read(sm.chain_addr(chain, sm.REG_ACT_STATUS), 0xF, 0xD)
        script.write(sm.chain_addr(chain, sm.REG_ACT_CTRL), 0x10 if chain == SHIFT_CHAIN else 0)

    script.write(sm.REG_IRQ_STATUS, 0xFFFFFFFF)
    script.write(REG_SEQ_CTRL, SEQ_CONTINUOUS | (0xF << 8))
    script.write(REG_SEQ_CMD, SEQ_START)
    for index in range(ITERATIONS_PER_CHAIN * CHAINS):
        # The ACLR target is judged after four iterations of each chain, so the
        # loop stops there for a dump and then goes on
        if index == TARGET_ITERATIONS * CHAINS:
            stop_and_dump(script)
            script.write(sm.REG_IRQ_STATUS, 0xFFFFFFFF)
            script.write(REG_SEQ_CMD, SEQ_START)
        script.wait(sm.REG_IRQ_STATUS, IRQ_ENGINE, 0, ITER_TIMEOUT, not_equal=True)
        for addr in (sm.REG_IRQ_STATUS, REG_SEQ_STATUS, REG_ITER_CYCLES, REG_UNREFINED_ERR,
                     REG_ALIGN_DELAY, REG_GAIN_I, REG_GAIN_Q):
            script.read(addr)
        script.write(sm.REG_IRQ_STATUS, IRQ_ENGINE)

    stop_and_dump(script)
    for addr in REG_DISCARD:
        script.read(addr)
    closing_reads(script)
    return script


CASES = {
    "baseline": dict(script=baseline_script, tdd=None),
    "adapt": dict(script=adapt_script, tdd=None, plusargs=("+solver_log",)),
}


# Build and run

def use_macros():
    global MACROS, BUILD
    MACROS = True
    BUILD = build_folder()
    os.environ["SBD_LOOP_MACROS"] = "1"


def build():
    """The closed-loop bench with the irq monitor, shared by every closed-loop suite."""
    # Suites start side by side, so the first one builds and the others wait for it
    os.makedirs(BUILD, exist_ok=True)
    with open(os.path.join(BUILD, "build.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        sources = ["-f", "rtl/sbd_asap7.f" if MACROS else "rtl/sbd.f"]
        if MACROS:
            sources += sorted(glob.glob("dv/macros/*.v", root_dir=ROOT))
        sources += sorted(glob.glob("dv/checkers/*.sv", root_dir=ROOT))
        sources += ["dv/tb/tb_pa.sv", "dv/tb/tb_orx.sv", "dv/tb/tb_loop.sv", "dv/tb/tb_irq_log.sv",
                    "dv/tb/tb_solver_log.sv"]
        # Measured on one iteration of 250,000 cycles: -O1 runs ten times faster than
        # -O0 for about 100 CPU-seconds more build, and -O2 runs no faster but builds
        # five times longer. --threads 2 doubled the CPU time of the run without
        # shortening it, so the model stays single-threaded.
        return run.verilator_build(ROOT, BUILD, "tb_loop", sources,
                                   "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1")


def write_case(name, script, stimulus=stimulus):
    folder = os.path.join(BUILD, "cases", name)
    os.makedirs(folder, exist_ok=True)
    for chain in range(CHAINS):
        write_stimulus(folder, chain, *stimulus(chain))
    with open(os.path.join(folder, "cmds.txt"), "w") as handle:
        handle.write(script.text())
    cycles = script.cycle + 2
    with open(os.path.join(folder, "meta.txt"), "w") as handle:
        handle.write(f"cycles {cycles}\nwatchdog {cycles + script.waits}\n")
    return folder


def simulate(binary, folder, name, plusargs=(), timeout=SIM_TIMEOUT):
    command = [binary, f"+case={folder}", "+verilator+rand+reset+2", "+verilator+seed+7",
               "+verilator+quiet", *plusargs]
    code, log, cpu, elapsed = run.run_timed(command, timeout=timeout, cwd=ROOT)
    run.record_time("loop", f"{name}/asap7" if MACROS else name, cpu, elapsed)
    if code is None:
        log = f"FAIL {name} timeout after {timeout} s\n"
    with open(os.path.join(folder, "sim.log"), "w") as handle:
        handle.write(log)
    verdict = next((line for line in log.splitlines() if line.startswith(("PASS", "FAIL"))),
                   None)
    if verdict is None:
        errors = [line for line in log.splitlines() if "%Error" in line or "Assertion" in line]
        verdict = f"FAIL {name} " + (errors[0] if errors else "no verdict")
    return verdict, elapsed


def shared(binary, name, key, compute):
    """compute() once for all the suites of a test run that ask with the same name and key.

    A calibration run is the same for every case of its file, and those cases
    run as suites of their own side by side. The first to ask runs it under a
    lock, and the others wait for it and take its result and its printed
    checks. The result holds for the same binary and for one test run only
    (one process group), so a coverage run always counts the calibration in
    its own data.
    """
    folder = os.path.join(BUILD, "cases", name)
    os.makedirs(folder, exist_ok=True)
    binary_stat = os.stat(binary)
    stamp = [os.getpgid(0), binary_stat.st_mtime_ns, binary_stat.st_size, key]
    path = os.path.join(folder, "shared.json")
    with open(os.path.join(folder, "shared.lock"), "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if os.path.exists(path):
            with open(path) as handle:
                saved = json.load(handle)
            if saved["stamp"] == stamp:
                print(f"{name}: run by another suite of this test run")
                print(saved["output"], end="")
                return saved["result"]
        output = io.StringIO()
        with contextlib.redirect_stdout(output):
            result = compute()
        print(output.getvalue(), end="")
        with open(path, "w") as handle:
            json.dump({"stamp": stamp, "result": result, "output": output.getvalue()}, handle)
    return result


def case_arguments(parser, cases):
    parser.add_argument("--only", choices=sorted(cases), action="append",
                        help="run this case only, can be repeated")
    parser.add_argument("--skip", choices=sorted(cases), action="append", default=[],
                        help="leave this case out, can be repeated")
    parser.add_argument("--macros", action="store_true",
                        help="run in the ASAP7 macro build of the bench")
    return parser


def chosen(args, cases):
    if args.macros:
        use_macros()
    return [name for name in args.only or cases if name not in args.skip]


def run_cases(names, run_case):
    """Build once, then run_case(binary, name) for every name, which returns its failed checks."""
    binary = build()
    if binary is None:
        print(f"0 passed, {len(names)} failed")
        return 1
    passed = failed = 0
    for name in names:
        failures = run_case(binary, name)
        if failures:
            failed += 1
            print(f"FAIL {name} {', '.join(failures[:8])}")
        else:
            passed += 1
            print(f"PASS {name}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


# Results

def signed16(words, shift):
    v = (words >> shift) & 0xFFFF
    return np.where(v & 0x8000, v - 0x10000, v)


def read_dumps(folder):
    """Windows of the dump as dicts of chain -> (dac valid, dac beats (C, 3, 2), pa (C, 3))."""
    windows = []
    with open(os.path.join(folder, "dump.txt")) as handle:
        for line in handle:
            fields = line.split()
            if fields[0] == "window":
                chains = [k for k in range(CHAINS) if (int(fields[3], 16) >> k) & 1]
                windows.append({"start": int(fields[1]), "length": int(fields[2]),
                                "chains": chains, "rows": []})
            else:
                windows[-1]["rows"].append(fields[1:])
    result = []
    for window in windows:
        rows = window["rows"]
        chains = {}
        for index, chain in enumerate(window["chains"]):
            base = 8 * index
            valid = np.array([int(r[base]) for r in rows], bool)
            words = np.array([int(r[base + 1], 16) for r in rows], dtype=object)
            dac = np.zeros((len(rows), 3, 2), np.int64)
            for lane in range(3):
                lane_words = np.array([(w >> (32 * lane)) & 0xFFFFFFFF for w in words], np.int64)
                dac[:, lane, 0] = signed16(lane_words, 0)
                dac[:, lane, 1] = signed16(lane_words, 16)
            hexes = "".join("".join(r[base + 2:base + 8]) for r in rows)
            pa = np.frombuffer(bytes.fromhex(hexes), ">f8").reshape(-1, 3, 2)
            chains[chain] = (valid, dac, pa[..., 0] + 1j * pa[..., 1])
        result.append({"start": window["start"], "length": window["length"], "chains": chains,
                       "complete": len(rows) == window["length"]})
    return result


def read_log(folder):
    """Reads as (cycle, addr, data, waited), waited None for a plain read."""
    entries = []
    with open(os.path.join(folder, "reads.txt")) as handle:
        for line in handle:
            fields = line.split()
            waited = int(fields[6]) if len(fields) > 6 else None
            entries.append((int(fields[0]), int(fields[2], 16), int(fields[3], 16), waited))
    return entries


def read_answers(folder, script):
    """pslverr of every WANY write by its label, or None when the log does not match the script."""
    path = os.path.join(folder, "answers.txt")
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        logged = [line.split() for line in handle if line.strip()]
    wanted = [command for command in script.cmds if command[0] == "WANY"]
    if len(logged) != len(wanted):
        return None
    answers = {}
    for label, command, fields in zip(script.any_labels, wanted, logged):
        if len(fields) != 4 or int(fields[1]) != command[1] or int(fields[2], 16) != command[2]:
            return None
        answers[label] = int(fields[3])
    return answers


def model_drive(beats):
    """Both CFR stages of the NumPy model on two periods, the second one returned."""
    beats = np.asarray(beats, np.int64)
    return cfr_drive(beats.tobytes(), beats.shape).copy()


# Checks ask for the CFR output of the same drive many times in a case
@functools.lru_cache(maxsize=8)
def cfr_drive(data, shape):
    beats = np.frombuffer(data, np.int64).reshape(shape)
    iq = np.concatenate([beats, beats]).reshape(-1, 2)
    blocks = len(iq) // 6
    for _ in range(2):
        iq, _, _ = sm.cfr_stage(iq, np.ones(blocks, bool), np.full(blocks, THRESHOLD),
                                np.full(blocks, sm.GAIN_UNITY), np.full(blocks, CFR_WINDOW),
                                wf.cfr_pulse())
    return iq.reshape(-1, 3, 2)[PERIOD:]


def pa_record(pa):
    """PA output samples of the DAC beats of the window but the last."""
    return pa[1:].reshape(-1)


# Checks that fail for a reason given in the README known issues. They are
# still run and printed, and one that passes fails the case until it is
# taken off this list.
KNOWN_CHECKS = set()


class Checks:
    def __init__(self):
        self.failed = []

    def __call__(self, name, ok, detail=""):
        if name in KNOWN_CHECKS:
            print(f"  {'XPASS' if ok else 'XFAIL'} {name} {detail}")
            if ok:
                self.failed.append(name)
            return
        print(f"  {'ok  ' if ok else 'FAIL'} {name} {detail}")
        if not ok:
            self.failed.append(name)


def irq_names(bits):
    return " ".join(name for k, name in enumerate(IRQ_NAMES) if (bits >> (16 + k)) & 1)


def window_aclr(window, chain):
    return sa.aclr(pa_record(window["chains"][chain][2]))


def check_baseline(folder, stims, check):
    windows = read_dumps(folder)
    check("dump_window", len(windows) == 1 and windows[0]["complete"])
    if not windows or not windows[0]["complete"]:
        return
    window = windows[0]
    reference = sp.baseline()
    print(f"  NumPy baseline of sbd_pa.py: {reference['output_aclr']['lower_dbc']:.2f} / "
          f"{reference['output_aclr']['upper_dbc']:.2f} dBc")
    for chain in range(CHAINS):
        valid, dac, pa = window["chains"][chain]
        beats, _ = stims[chain]
        source = sa.aclr(sp.beats_to_complex(beats))
        drive = model_drive(beats)
        first = (window["start"] - sm.DP_LAT) % PERIOD
        drive = np.roll(drive, -first, axis=0)[:len(dac)]
        check(f"chain{chain}/dac_valid", valid.all())
        mismatches = int(np.any(dac != drive, axis=(1, 2)).sum())
        check(f"chain{chain}/dac_equals_cfr_model", mismatches == 0, f"{mismatches} beats differ")

        model_pa = sp.pa(sp.beats_to_complex(dac))
        got = pa_record(pa)
        error = np.max(np.abs(got[8:] - model_pa[:len(got)][8:]))
        check(f"chain{chain}/pa_equals_model", error <= 1e-9 * np.max(np.abs(model_pa)),
              f"max error {error:.2e}")

        bench = sa.aclr(got)
        numpy = sa.aclr(sp.pa(sp.beats_to_complex(drive))[:len(got)])
        drive_aclr = sa.aclr(sp.beats_to_complex(dac))
        for side in ("lower_dbc", "upper_dbc"):
            diff = bench[side] - numpy[side]
            check(f"chain{chain}/{side}", abs(diff) <= BASELINE_TOLERANCE_DB,
                  f"bench {bench[side]:.2f} NumPy {numpy[side]:.2f} "
                  f"(source {source[side]:.2f}, PA input {drive_aclr[side]:.2f})")
        check(f"chain{chain}/source_clean", max(source["lower_dbc"], source["upper_dbc"]) <= -60)


def check_adapt(folder, stims, check):
    log = read_log(folder)

    # Each engine event is a wait on IRQ_STATUS followed by the reads of its results
    events = []
    for index, (cycle, addr, data, waited) in enumerate(log):
        if waited is not None and addr == sm.REG_IRQ_STATUS:
            reads = {a: d for _, a, d, w in log[index + 1:index + 8] if w is None}
            events.append((cycle, reads))
    iterations = []
    for index, (cycle, reads) in enumerate(events):
        bits = reads.get(sm.REG_IRQ_STATUS, 0)
        cycles = reads.get(REG_ITER_CYCLES)
        if bits & (1 << 16):
            iterations.append(cycles)
        print(f"  event {index} cycle {cycle}: {irq_names(bits)}, ITER_CYCLES {cycles}, "
              f"SEQ_STATUS {reads.get(REG_SEQ_STATUS, 0):08x}, "
              f"ALIGN_DELAY {reads.get(REG_ALIGN_DELAY, 0):08x}, "
              f"UNREFINED_ERR {reads.get(REG_UNREFINED_ERR, 0)}")
    wanted = ITERATIONS_PER_CHAIN * CHAINS
    check("iterations_done", len(iterations) == wanted, f"{len(iterations)} of {wanted}")
    # Skips, pivot and alignment failures are not expected on this loop
    bad = [reads for _, reads in events if reads.get(sm.REG_IRQ_STATUS, 0) & (0x1C << 16)]
    check("no_failures", not bad, f"{len(bad)} events with a skip or a failure")

    # After the fourth iteration of a chain the loop sits at its error floor,
    # and the refinement of the loaded system gives tables no worse than the
    # ones in use, so at most one rollback per chain is allowed from then on.
    # Chains take their turns in order, as no skip or failure is allowed.
    rolled = [index for index, (_, reads) in enumerate(events)
              if reads.get(sm.REG_IRQ_STATUS, 0) & (0x02 << 16)]
    late = [index for index in rolled if index >= CONVERGED_FROM]
    per_chain = [sum(1 for index in rolled if index % CHAINS == chain) for chain in range(CHAINS)]
    late_chain = [sum(1 for index in late if index % CHAINS == chain) for chain in range(CHAINS)]
    print(f"  rollbacks: {len(rolled)} of {len(events)} iterations, events {rolled}, "
          f"per chain {per_chain}, after the fourth iteration {late_chain}")
    check("kept_after_convergence", max(late_chain) <= ROLLBACKS_ALLOWED,
          f"{len(late)} of {len(events) - CONVERGED_FROM} iterations after the fourth of each "
          f"chain rolled back ({late_chain} per chain), at most {ROLLBACKS_ALLOWED} per chain")
    if iterations:
        check("iter_cycles", max(iterations) <= ITER_BUDGET,
              f"max {max(iterations)}, mean {np.mean(iterations):.0f}")
    discards = [data for _, addr, data, _ in log if addr in REG_DISCARD]
    print(f"  discards TDD/OBS/CLIP/LOWPWR: {discards}")

    windows = read_dumps(folder)
    complete = len(windows) == 2 and all(window["complete"] for window in windows)
    check("dump_windows", complete, f"{len(windows)} windows")
    if not complete:
        return
    for window, count in zip(windows, (TARGET_ITERATIONS, ITERATIONS_PER_CHAIN)):
        for chain in range(CHAINS):
            result = window_aclr(window, chain)
            for side in ("lower_dbc", "upper_dbc"):
                check(f"chain{chain}/{side}_{count}", result[side] <= ACLR_TARGET_DBC,
                      f"{result[side]:.2f} dBc after {count} iterations")


CHECKERS = {"baseline": check_baseline, "adapt": check_adapt}


def run_case(binary, name):
    case = CASES[name]
    stims = [stimulus(chain, case["tdd"]) for chain in range(CHAINS)]
    folder = write_case(name, case["script"](), stims.__getitem__)
    verdict, elapsed = simulate(binary, folder, name, case.get("plusargs", ()))
    print(f"{name}: {verdict} ({elapsed:.0f} s)")
    check = Checks()
    check("simulation", verdict.startswith("PASS"), verdict)
    CHECKERS[name](folder, stims, check)
    return check.failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("cases", nargs="*", default=["baseline"], choices=sorted(CASES),
                        help="cases to run, baseline by default")
    parser.add_argument("--macros", action="store_true",
                        help="run in the ASAP7 macro build of the bench")
    args = parser.parse_args()
    if args.macros:
        use_macros()
    return run_cases(args.cases, run_case)


if __name__ == "__main__":
    sys.exit(main())
