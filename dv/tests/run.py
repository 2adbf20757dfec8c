#!/usr/bin/env python3
"""Generate the cases with the model, build the testbench and run every case."""
import argparse
import fnmatch
import glob
import importlib
import os
import shutil
import subprocess
import sys
import tempfile
import time
import traceback
import zlib
from concurrent.futures import FIRST_COMPLETED, ProcessPoolExecutor, wait

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TESTS = os.path.join(ROOT, "dv", "tests")
CASES = os.path.join(ROOT, "build", "cases")
sys.path[:0] = [os.path.join(ROOT, "dv", "model"), TESTS]

SIM_TIMEOUT = 900
# Where each run spends its time: one line per build, suite and case
TIMING = os.environ.get("SBD_TIMING") or os.path.join(ROOT, "build", "timing.txt")


def run_timed(command, timeout=None, **kwargs):
    """Run a command with its output in a file; returns (exit code or None after a
    time-out, output text, CPU seconds of the command and its children, wall seconds)."""
    start = time.time()
    with tempfile.TemporaryFile("w+") as out:
        process = subprocess.Popen(command, stdout=out, stderr=subprocess.STDOUT, text=True,
                                   **kwargs)
        timed_out = False
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if timeout is not None and time.time() - start > timeout:
                process.kill()
                timed_out = True
            time.sleep(0.05)
        process.returncode = os.waitstatus_to_exitcode(status)
        out.seek(0)
        text = out.read()
    return (None if timed_out else process.returncode), text, \
        usage.ru_utime + usage.ru_stime, time.time() - start


def record_time(kind, name, cpu, wall):
    os.makedirs(os.path.dirname(TIMING), exist_ok=True)
    with open(TIMING, "a") as handle:
        handle.write(f"{kind} {name} {cpu:.1f} {wall:.1f}\n")


def case_modules():
    for path in sorted(glob.glob(os.path.join(TESTS, "cases_*.py"))):
        yield importlib.import_module(os.path.basename(path)[:-3])


def all_cases():
    cases = {}
    for module in case_modules():
        for name, builder in module.CASES:
            if name in cases:
                raise SystemExit(f"case {name} defined twice")
            cases[name] = builder
    return cases


def case_seed(name):
    return zlib.crc32(name.encode()) % 1000000 + 1


def known_failures():
    path = os.path.join(TESTS, "known_failures.txt")
    names = {}
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                line = line.strip()
                if line and not line.startswith("#"):
                    name, _, reason = line.partition(" ")
                    names[name] = reason.strip()
    return names


# Case files

def beat_lines(data):
    """Hex text of (N, 4, 3, 2) samples, one line per cycle, chain 3 first."""
    data = np.asarray(data, dtype=np.int64) & 0xFFFF
    words = (data[..., 1] << 16) | data[..., 0]
    return [" ".join("%08x%08x%08x" % (chain[2], chain[1], chain[0]) for chain in row[::-1])
            for row in words.tolist()]


def valid_digits(valid):
    weights = 1 << np.arange(valid.shape[1])
    return ["%x" % value for value in (np.asarray(valid, dtype=np.int64) @ weights).tolist()]


def write_case(name, builder):
    from sbd_model import SbdModel

    tvalid, tdata, cmds, bounds, *checks = builder()
    tvalid = np.asarray(tvalid, dtype=bool)
    tdata = np.asarray(tdata, dtype=np.int64)
    cycles = len(tvalid)

    # A read may carry a compare mask as a fourth field, which the model never sees,
    # and a held transfer the cycles it is held for last, which the model needs not.
    # A write in reset is a bench command only, because it must change nothing.
    model_cmds = []
    masks = []
    for command in cmds:
        if command[0] == "WRST":
            continue
        if command[0] == "R" and len(command) > 3:
            masks.append(command[3])
            command = command[:3]
        else:
            masks.append(0xFFFFFFFF)
            command = command[:5]
        model_cmds.append(tuple(command))

    # A case may ask for a power-on reset other than the bench's own
    init_reset = getattr(builder, "init_reset", None)
    result = SbdModel().run(tvalid, tdata, model_cmds, init_reset)
    answers = iter(zip(model_cmds, masks, result["apb"]))
    modelled = iter(result["apb"])
    by_command = {id(c): next(modelled) for c in cmds if c[0] != "WRST"}
    notes = [check(by_command.get) for check in checks]

    folder = os.path.join(CASES, name)
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "stim.hex"), "w") as handle:
        for valid, beats in zip(valid_digits(tvalid), beat_lines(tdata)):
            handle.write(f"{valid} {beats}\n")

    dac_valid = np.asarray(result["dac_valid"], dtype=bool)
    irq = np.asarray(result["irq"], dtype=np.int64)
    with open(os.path.join(folder, "expect.hex"), "w") as handle:
        for valid, line_irq, beats in zip(valid_digits(dac_valid), irq.tolist(),
                                          beat_lines(result["dac_data"])):
            handle.write(f"{valid} {line_irq} {beats}\n")

    with open(os.path.join(folder, "cmds.txt"), "w") as handle:
        for original in cmds:
            if original[0] == "WRST":
                _, cycle, addr, data, strb, length = original
                handle.write(f"WRST {cycle} {addr:04x} {data & 0xFFFFFFFF:08x} {strb:x} "
                             f"{length}\n")
                continue
            command, mask, answer = next(answers)
            kind, cycle = command[0], command[1]
            if kind == "RST":
                handle.write(f"RST {cycle} {command[2]}\n")
                continue
            rdata, slverr = answer
            held = len(original) > (5 if kind == "W" else 4)
            hold = f" {original[-1]}" if held else ""
            if kind == "W":
                strb = command[4] if len(command) > 4 else 0xF
                handle.write(f"W {cycle} {command[2]:04x} {command[3] & 0xFFFFFFFF:08x} "
                             f"{strb:x} {int(slverr)}{hold}\n")
            else:
                if rdata is None:
                    rdata, mask = 0, 0
                handle.write(f"R {cycle} {command[2]:04x} {int(rdata) & 0xFFFFFFFF:08x} "
                             f"{mask:08x} {int(slverr)}{hold}\n")
        for chain, threshold in bounds:
            handle.write(f"BOUND {chain} {threshold:04x}\n")

    with open(os.path.join(folder, "meta.txt"), "w") as handle:
        handle.write(f"cycles {cycles}\n")
        handle.write(f"seed {case_seed(name)}\n")
        if init_reset:
            handle.write(f"init_reset {init_reset}\n")
        if builder.__doc__:
            handle.write(f"# {builder.__doc__.strip()}\n")
        for note in notes:
            handle.write(f"# {note}\n")


def generate(item):
    name, builder = item
    try:
        write_case(name, builder)
        return name, None
    except Exception:
        return name, "model: " + traceback.format_exc().strip().splitlines()[-1]


# Testbench build

def verilator_build(root, folder, top, sources, optimise=None):
    """Build a Verilator testbench into folder, or reuse it when nothing changed.

    A rebuild happens when any RTL file or any file that the last build read
    (the dependency list Verilator writes) is newer than the binary, or when
    the command itself changed. optimise is passed to make, None keeps
    Verilator's default.
    """
    obj = os.path.join(folder, "obj")
    binary = os.path.join(obj, "V" + top)
    command = ["verilator", "--binary", "--timing", "--assert", "--build-jobs", "2"]
    # Verilator joins its C++ into one file per build job, which any RTL change
    # alters. Copies of the tree that differ by one line keep the files apart,
    # so ccache compiles only the few that changed.
    if os.environ.get("SBD_SEPARATE_FILES"):
        command += ["--output-groups", "0"]
    if optimise:
        command += ["-MAKEFLAGS", optimise]
    command += ["--x-assign", "unique", "--x-initial", "unique", "--timescale", "1ns/1ps",
                "-Wno-fatal", "-Wno-lint", "-Wno-style", "--top-module", top,
                "--Mdir", os.path.relpath(obj, root), "-Irtl", "-Idv/tb"]
    command += [os.path.relpath(os.path.join(root, path), root) if not path.startswith("-")
                else path for path in sources]

    stamp = os.path.join(folder, "command.txt")
    if os.path.exists(binary) and os.path.exists(stamp):
        with open(stamp) as handle:
            same = handle.read() == " ".join(command)
        inputs = [os.path.join(root, path) for path in glob.glob("rtl/*", root_dir=root)]
        inputs += build_inputs(root, os.path.join(obj, f"V{top}__ver.d"))
        newest = max(os.path.getmtime(path) if os.path.exists(path) else float("inf")
                     for path in inputs)
        if same and newest < os.path.getmtime(binary):
            return binary

    os.makedirs(folder, exist_ok=True)
    code, text, cpu, wall = run_timed(command, cwd=root, env=compiler_cache(root))
    record_time("build", os.path.relpath(folder, root), cpu, wall)
    with open(os.path.join(folder, "build.log"), "w") as handle:
        handle.write(text)
    if code != 0 or not os.path.exists(binary):
        errors = [line for line in text.splitlines() if "%Error" in line or "error:" in line]
        print(f"BUILD ERROR, see {os.path.relpath(folder, root)}/build.log")
        print("\n".join(errors[:20]))
        return None
    with open(stamp, "w") as handle:
        handle.write(" ".join(command))
    return binary


def macro_sources(root):
    """Define and macro models that turn a unit bench into the ASAP7 macro build."""
    return ["-DSBD_ASAP7_MACROS"] + sorted(glob.glob(os.path.join(root, "dv", "macros", "*.v")))


def compiler_cache(root):
    """Environment for a build that compiles through ccache when it is installed.

    Most of the C++ of a bench is the same from one build to the next (the
    mutant copies, a rebuild after a one-line change), so the compiler runs
    only for the files that changed. Paths are taken relative to the tree, so
    copies of the tree share the cache."""
    env = dict(os.environ)
    if shutil.which("ccache"):
        env.setdefault("CCACHE_DIR", os.path.join(root, "build", "ccache"))
        env.update(OBJCACHE="ccache", CCACHE_BASEDIR=os.path.realpath(root),
                   CCACHE_NOHASHDIR="1")
    return env


def build_inputs(root, depend):
    """Source files read by the last build, from the dependency file of Verilator."""
    if not os.path.exists(depend):
        return [depend]
    with open(depend) as handle:
        text = handle.read().replace("\\\n", " ")
    _, _, inputs = text.partition(" : ")
    return [os.path.join(root, path) for path in inputs.split()
            if not os.path.isabs(path) or path.startswith(root)]


def build(macros, name=None):
    folder = os.path.join(ROOT, "build", name or ("tb_asap7" if macros else "tb"))
    sources = ["-f", "rtl/sbd_asap7.f" if macros else "rtl/sbd.f"]
    if macros:
        sources += sorted(glob.glob("dv/macros/*.v", root_dir=ROOT))
    sources += sorted(glob.glob("dv/checkers/*.sv", root_dir=ROOT))
    sources += ["dv/tb/tb_obs_source.sv", "dv/tb/tb_top.sv"]
    # The generated C++ is large: -O0 builds it about eight times faster than
    # the default and the cases still run in seconds
    return verilator_build(ROOT, folder, "tb_top", sources,
                           "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0")


# Simulation

def simulate(item, seed=None, init_reset=None, log_name="sim.log", kind="case"):
    """One run of a generated case, as (name, error or None). The seed and the
    power-on reset default to the case's own."""
    name, binary = item
    folder = os.path.join(CASES, name)
    if init_reset is None:
        with open(os.path.join(folder, "meta.txt")) as handle:
            for line in handle:
                key, _, value = line.partition(" ")
                if key == "init_reset":
                    init_reset = int(value)
    command = [binary, f"+case={folder}", "+verilator+rand+reset+2",
               f"+verilator+seed+{case_seed(name) if seed is None else seed}", "+verilator+quiet"]
    if init_reset is not None:
        command.append(f"+init_reset={init_reset}")
    code, log, cpu, wall = run_timed(command, timeout=SIM_TIMEOUT, cwd=ROOT)
    record_time(kind, name if log_name == "sim.log" else f"{name}/{log_name[:-4]}", cpu, wall)
    if code is None:
        return name, f"timeout after {SIM_TIMEOUT} s"
    with open(os.path.join(folder, log_name), "w") as handle:
        handle.write(log)

    lines = log.splitlines()
    if code == 0 and f"PASS {name}" in lines:
        return name, None
    for line in lines:
        if line.startswith("FAIL "):
            return name, line.split(" ", 2)[2] if line.count(" ") >= 2 else "failed"
    for line in lines:
        if "%Error" in line or "Assertion" in line:
            return name, line.strip()
    return name, f"exit code {code} without a verdict"


# Suites that report for themselves: the model checks and the unit testbenches
SUITES = {
    "model_checks": [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", "dv/model"],
    "unit_tablegen": [sys.executable, "dv/unit/tablegen/run.py"],
    "unit_capture": [sys.executable, "dv/unit/capture/run.py"],
    "unit_capture_edges": [sys.executable, "dv/unit/capture/run.py", "--edges"],
    "unit_correlator": [sys.executable, "dv/unit/correlator/run.py"],
    "unit_capture_asap7": [sys.executable, "dv/unit/capture/run.py", "--macros"],
    "unit_capture_edges_asap7": [sys.executable, "dv/unit/capture/run.py", "--edges", "--macros"],
    "unit_correlator_asap7": [sys.executable, "dv/unit/correlator/run.py", "--macros"],
    "unit_solver": [sys.executable, "dv/unit/solver/run.py"],
    "cfr_target_figures": [sys.executable, "dv/tests/cases_cfr.py"],
    "loop_baseline": [sys.executable, "dv/tests/loop.py", "baseline"],
    "loop_adapt": [sys.executable, "dv/tests/loop.py", "adapt"],
    "adapt_checks": [sys.executable, "dv/tests/loop_cases.py"],
    "loop_irq": [sys.executable, "dv/tests/loop_irq.py"],
    "loop_reset": [sys.executable, "dv/tests/loop_reset.py"],
    "reset_from_x": [sys.executable, "dv/tests/reset_x.py"],
    "loop_access": [sys.executable, "dv/tests/loop_access.py", "--only", "engine_access_rules"],
    "loop_refused_read": [sys.executable, "dv/tests/loop_access.py", "--only",
                          "engine_refused_read"],
    "loop_stop_decide": [sys.executable, "dv/tests/loop_control.py",
                         "--only", "control_stop_decide"],
    "loop_verify": [sys.executable, "dv/tests/loop_verify.py"],
    "loop_edge_stop_idle": [sys.executable, "dv/tests/loop_outcomes.py", "--only",
                            "edge_stop_idle"],
    "loop_edge_mem_end": [sys.executable, "dv/tests/loop_outcomes.py", "--only",
                          "edge_mem_end"],
    "loop_edge_commit_beat_pending": [sys.executable, "dv/tests/loop_outcomes.py", "--only",
                                      "edge_commit_beat_pending"],
    "loop_edge_setup_in_reset": [sys.executable, "dv/tests/loop_outcomes.py", "--only",
                                 "edge_setup_in_reset"],
    "loop_edge_verify_skip": [sys.executable, "dv/tests/loop_outcomes.py", "--only",
                              "edge_verify_skip"],
    "loop_edge_cmd_pairs": [sys.executable, "dv/tests/loop_outcomes.py", "--only",
                            "edge_cmd_pairs"],
    "loop_edge_held_commit": [sys.executable, "dv/tests/loop_outcomes.py", "--only",
                              "edge_held_commit"],
    "loop_edge_init_access": [sys.executable, "dv/tests/loop_outcomes.py", "--only",
                              "edge_init_access"],
    "loop_edge_stop_holdoff": [sys.executable, "dv/tests/loop_outcomes.py", "--only",
                               "edge_stop_holdoff"],
    "loop_edge_mode_switch": [sys.executable, "dv/tests/loop_outcomes.py", "--only",
                              "edge_mode_switch"],
    "loop_edge_round_switch": [sys.executable, "dv/tests/loop_outcomes.py", "--only",
                               "edge_round_switch"],
    "loop_edge_engine_commit_beat": [sys.executable, "dv/tests/loop_outcomes.py", "--only",
                                     "edge_engine_commit_beat"],
    "loop_boundary_mem_read": [sys.executable, "dv/tests/loop_boundary.py", "--only",
                               "boundary_mem_read"],
    "loop_boundary_init_bypass": [sys.executable, "dv/tests/loop_boundary.py", "--only",
                                  "boundary_init_bypass"],
    "loop_boundary_mem_reset": [sys.executable, "dv/tests/loop_boundary.py", "--only",
                                "boundary_mem_reset"],
    "loop_boundary_mem_reset_busy": [sys.executable, "dv/tests/loop_boundary.py", "--only",
                                     "boundary_mem_reset_busy"],
    "loop_boundary_mem_reset_cut": [sys.executable, "dv/tests/loop_boundary.py", "--only",
                                    "boundary_mem_reset_cut"],
    "loop_soak_3308": [sys.executable, "dv/tests/loop_soak.py", "--only", "soak_loop_3308"],
    "loop_soak_6007": [sys.executable, "dv/tests/loop_soak.py", "--only", "soak_loop_6007"],
    "loop_soak_1065": [sys.executable, "dv/tests/loop_soak.py", "--only", "soak_loop_1065"],
    "loop_soak_2068": [sys.executable, "dv/tests/loop_soak.py", "--only", "soak_loop_2068"],
    "loop_asap7_buffers": [sys.executable, "dv/tests/loop_buffers.py", "--macros", "--only",
                           "buffers_whole"],
    "loop_asap7_align_stop": [sys.executable, "dv/tests/loop_buffers.py", "--macros", "--only",
                              "buffers_align_stop"],
}

# The CFR target records run as four suites of eight, one per record group of cases_cfr.py
SUITES.update({f"cfr_records_{group}": [sys.executable, "dv/tests/cases_cfr.py", "--group",
                                        str(group)] for group in range(4)})

# Each guard case is a suite of its own, so one can be listed as a known failure alone
GUARD_CASES = ("commit_steps", "commit_pending", "commit_lead", "commit_wait", "init_pending",
               "initialise", "zero_gain", "small_gain", "verify_zero_gain", "gain_limit_zero",
               "first_reason", "verify_power_edge", "empty_mask", "bypass_verify",
               "shadow_dropped", "feedback_step", "commit_stop")
SUITES.update({f"loop_guard_{name}": [sys.executable, "dv/tests/loop_guard.py", "--only",
                                      f"guard_{name}"] for name in GUARD_CASES})

# Each bypass edge is a suite of its own, so it can be listed as a known failure alone
SUITES.update({f"loop_bypass_edge_{name}": [sys.executable, "dv/tests/loop_bypass_edge.py",
                                            "--only", f"bypass_edge_{name}"]
               for name in ("set_last", "set_after", "clear_first", "clear_late")})

# Each capture edge is a suite of its own, so it can be listed as a known failure alone
SUITES.update({f"loop_{name}": [sys.executable, "dv/tests/loop_capture.py", "--only", name]
               for name in ("capture_edge_tdd", "capture_edge_obs", "capture_edge_rail",
                            "capture_align_kept")})

# The control and corner cases are long, so each runs as a suite of its own and
# they spread over the cores
SUITES.update({f"loop_{name}": [sys.executable, "dv/tests/loop_control.py", "--only", name]
               for name in ("control_stop_early", "control_stop_late", "control_mask_mode",
                            "control_rotations", "control_verify_discard",
                            "control_verify_before_discard", "control_verify_error",
                            "control_reset_capture", "control_reset_correlate",
                            "control_reset_commit")})
SUITES.update({f"loop_{name}": [sys.executable, "dv/tests/loop_corners.py", "--only", name]
               for name in ("corner_singular", "corner_feedback", "corner_delay_255",
                            "corner_tdd_capture", "corner_rule_edges", "corner_verify_discard",
                            "corner_delay_256", "corner_delay_257")})

# Each stop case is a suite of its own, so one can be listed as a known failure alone
SUITES.update({f"loop_{name}": [sys.executable, "dv/tests/loop_stops.py", "--only", name]
               for name in ("stop_holdoff_verify_before", "stop_holdoff_verify_after",
                            "stop_quiet_held_commit", "stop_select_settle", "stop_commit_settle",
                            "stop_capture_try", "stop_edge_commit", "stop_edge_decide",
                            "stop_edge_end", "stop_edge_next", "stop_sweep_quiet",
                            "stop_sweep_holdoff", "stop_generate_wait", "stop_held_commit_edge",
                            "stop_verify_last_try", "stop_verify_align_fail")})

# Each settings case is a suite of its own, so one can be listed as a known failure alone
SUITES.update({f"loop_{name}": [sys.executable, "dv/tests/loop_settings.py", "--only", name]
               for name in ("settings_sequencer", "settings_capture", "settings_align",
                            "settings_solve", "settings_commit", "settings_margin")})

# Each steadiness and loading case is a suite of its own, so one can be listed as a known failure alone
SUITES.update({f"loop_{name}": [sys.executable, "dv/tests/loop_steady.py", "--only", name]
               for name in ("steady_step_1db_before", "steady_step_1db_after",
                            "steady_step_10db_before", "steady_step_10db_after",
                            "steady_dropout_before", "steady_dropout_after", "steady_dropout_short",
                            "steady_after_at_once", "steady_all_tries", "steady_worse_2x",
                            "steady_worse_3x")})
SUITES.update({f"loop_{name}": [sys.executable, "dv/tests/loop_loading.py", "--only", name]
               for name in ("loading_solve", "loading_refine", "refined_loading_solve",
                            "refined_loading_refine", "solution_pivot_zero")})
SUITES.update({f"loop_review_{name}": [sys.executable, "dv/tests/loop_review.py", "--only",
                                        f"review_{name}"]
               for name in ("budget", "readback", "loading_edge", "all_tries", "step_1db_before",
                            "step_1db_after", "step_10db_before", "step_10db_after",
                            "dropout_before", "dropout_after", "dropout_short_after",
                            "worse_2x", "worse_3x")})


SUITES["short_power_on_reset"] = [sys.executable, "dv/tests/run.py", "--short-power-on-reset"]


# The suites that run longest start first, in this order
LONG_SUITES = ("loop_adapt", "loop_control_rotations", "loop_reset", "loop_verify",
               "adapt_checks", "loop_soak_3308", "loop_soak_1065", "loop_soak_6007",
               "loop_soak_2068", "loop_corner_delay_255", "loop_control_stop_late",
               "loop_corner_singular", "loop_baseline")


# Short power-on resets

# Short cases that are played again after a power-on reset of one and of two
# cycles, each under seeds other than its own
POWER_ON_CASES = ("dir_registers", "dir_apb_in_reset", "dir_header_fields", "dir_irq_sources",
                  "reset_edges", "reset_actuator", "reset_cfr_first_beat", "stream_bypass_tdd",
                  "stream_identity", "dir_bank_swap", "dir_tdd_cfr", "dir_pulse_read_busy")
POWER_ON_RESETS = (1, 2)
POWER_ON_SEEDS = 2


def power_on_runs():
    """(run name, case, power-on reset length, seed) of every run of the suite."""
    for name in POWER_ON_CASES:
        for length in POWER_ON_RESETS:
            for index in range(POWER_ON_SEEDS):
                seed = case_seed(f"{name}/init_reset={length}/{index}")
                if seed == case_seed(name):
                    seed += 1
                yield f"{name}/init_reset={length}/seed={seed}", name, length, seed


def short_power_on_reset():
    """Suite short_power_on_reset, with its verdicts printed as make test prints them."""
    global CASES
    # The suite runs beside the other runs, so it keeps its cases and its bench apart
    CASES = os.path.join(ROOT, "build", "power_on", "cases")
    cases = all_cases()
    failures = {}
    for name in POWER_ON_CASES:
        _, error = generate((name, cases[name])) if name in cases else (name, "no such case")
        if error:
            failures[name] = error
    binary = build(False, "tb_power_on")

    names = []
    for run_name, name, length, seed in power_on_runs():
        names.append(run_name)
        if name in failures or binary is None:
            failures[run_name] = failures.get(name, "testbench build failed")
            continue
        # Timed apart from the top-level cases, because the suite's own time holds these runs
        _, error = simulate((name, binary), seed, length,
                            f"sim_init_reset_{length}_seed_{seed}.log", "power_on")
        if error:
            failures[run_name] = error
    return 1 if verdicts(names, failures) else 0


def run_suite(item):
    name, command = item
    log = os.path.join(ROOT, "build", f"{name}.log")
    os.makedirs(os.path.dirname(log), exist_ok=True)
    code, text, cpu, wall = run_timed(command, cwd=ROOT,
                                      env=dict(os.environ, SBD_TEST_ROOT=ROOT, SBD_TIMING=TIMING))
    record_time("suite", name, cpu, wall)
    with open(log, "w") as handle:
        handle.write(text)
    lines = [line.strip() for line in text.splitlines() if line.strip()]
    last = lines[-1] if lines else "no output"
    if code != 0:
        return name, f"exit {code}: {last} (build/{name}.log)"
    return name, None


def timing_summary(top=12):
    """CPU time by builds, suites and top-level cases, from the lines of this run."""
    rows = []
    if os.path.exists(TIMING):
        with open(TIMING) as handle:
            for line in handle:
                kind, name, cpu, wall = line.split()
                rows.append((kind, name, float(cpu), float(wall)))
    total = {kind: sum(r[2] for r in rows if r[0] == kind) for kind in ("build", "suite", "case")}
    # A suite's time holds the builds it made; the top-level bench is built outside the suites
    outside = sum(r[2] for r in rows if r[0] == "build" and r[1].endswith(("/tb", "/tb_asap7")))
    print(f"CPU time: all {(total['suite'] + total['case'] + outside) / 60:.1f} min; "
          f"builds {total['build'] / 60:.1f} min, suites with their builds "
          f"{total['suite'] / 60:.1f} min, top-level cases {total['case'] / 60:.1f} min")
    for kind, name, cpu, wall in sorted(rows, key=lambda r: -r[2])[:top]:
        print(f"  {kind:5} {name:40} {cpu:8.1f} s CPU {wall:8.1f} s wall")


def run_all(cases, suites, jobs, macros=False, initializer=None):
    """Generate the cases, then run the suites and the top-level cases in one pool.

    The longest suites go first, and the top-level bench builds beside them,
    so the short runs fill the cores behind the long ones."""
    failures = {}
    with ProcessPoolExecutor(max_workers=jobs, initializer=initializer) as pool:
        for name, error in pool.map(generate, cases.items()):
            if error:
                failures[name] = error
        pending = {pool.submit(build, macros)} if cases else set()
        order = sorted(suites.items(), key=lambda item: (
            LONG_SUITES.index(item[0]) if item[0] in LONG_SUITES else len(LONG_SUITES)))
        pending.update(pool.submit(run_suite, item) for item in order)
        while pending:
            done, pending = wait(pending, return_when=FIRST_COMPLETED)
            for future in done:
                result = future.result()
                if isinstance(result, tuple):
                    name, error = result
                    if error:
                        failures[name] = error
                elif result is None:
                    for name in cases:
                        failures.setdefault(name, "testbench build failed")
                else:
                    pending.update(pool.submit(simulate, (name, result))
                                   for name in cases if name not in failures)
    return failures


def verdicts(names, failures):
    """Print one verdict per run; a known failure that passes is a failure too."""
    expected_fail = known_failures()
    passed = failed = expected = 0
    for name in names:
        error = failures.get(name)
        if name in expected_fail:
            if error:
                expected += 1
                print(f"XFAIL {name} {error}")
            else:
                failed += 1
                print(f"XPASS {name} listed as a known failure: {expected_fail[name]}")
        elif error:
            failed += 1
            print(f"FAIL {name} {error}")
        else:
            passed += 1
            print(f"PASS {name}")
    timing_summary()
    if expected:
        print(f"{expected} known failures")
    print(f"{passed} passed, {failed} failed")
    return failed


def select(patterns):
    """Top-level cases and suites whose names match any of the shell patterns."""
    cases = all_cases()
    suites = dict(SUITES)
    if patterns:
        cases = {name: builder for name, builder in cases.items()
                 if any(fnmatch.fnmatchcase(name, pattern) for pattern in patterns)}
        suites = {name: command for name, command in suites.items()
                  if any(fnmatch.fnmatchcase(name, pattern) for pattern in patterns)}
    return cases, suites


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--only", nargs="+", metavar="NAME",
                        help="case names or shell patterns to run")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--macros", action="store_true",
                        help="build with the ASAP7 macro models")
    parser.add_argument("--short-power-on-reset", action="store_true",
                        help="run the suite short_power_on_reset alone, as make test does")
    args = parser.parse_args()
    if args.short_power_on_reset:
        return short_power_on_reset()

    cases, suites = select(args.only)
    if not cases and not suites:
        print("no case selected")
        print("0 passed, 1 failed")
        return 1
    if os.path.exists(TIMING):
        os.remove(TIMING)
    failures = run_all(cases, suites, args.jobs, args.macros)
    return 1 if verdicts(list(suites) + list(cases), failures) else 0


if __name__ == "__main__":
    sys.exit(main())
