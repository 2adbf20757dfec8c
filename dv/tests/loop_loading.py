#!/usr/bin/env python3
"""Closed-loop cases for the solver loadings written while a solve runs, and the solution after a pivot failure."""
import math
import sys

import numpy as np

import loop
import loop_cases as lc
import loop_irq as li
import loop_reset as lr
import loop_settings as ls
from cases_header import load_header
from loop_irq import wait_step

am = lc.am
H = load_header()
MAX32 = 0xFFFFFFFF

CHAIN = 0
SEED = 120
# Four stimulus periods between the starts, so every run captures the same beats
SPACING = 4 * loop.PERIOD
# The first solve has a budget of 7,000 cycles, so a write this far in lands in the refinement
REFINE_AT = 10_000
# Cycles from the write to the end of solve that show the write landed inside it
SOLVE_LEFT = 1000

# Register: (value the run starts with, value written, solution items it governs)
LOADINGS = {
    "loading": ("LOADING", 200, 24, "x0"),
    "refined_loading": ("REFINED_LOADING", 2, 16, "dc"),
}
PHASES = ("solve", "refine")


def solution_reads(script, tag):
    lc.read_memory(script, CHAIN, H.SBD_MEM_ACC, 6 * lc.ACC_ITEMS, tag)
    lc.read_memory(script, CHAIN, H.SBD_MEM_SOLUTION, 2 * lc.SOLUTION_ITEMS, tag)


def stopped_run(script, tag, beat, write=None, at=0):
    """One single iteration from the given beat, stopped in generate, with an optional write
    (address, value) at cycle at of solve."""
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)
    lc.align_to_beat(script, beat, (tag, "aligned"), 2 * SPACING)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
    wait_step(script, tag, H.SBD_STEP_SOLVE, "solve")
    if write is not None:
        script.at(script.cycle + at)
        script.write(*write)
        script.read(H.SBD_REG_SEQ_STATUS, label=(tag, "written_in"))
    wait_step(script, tag, H.SBD_STEP_GENERATE, "generate")
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_STOP)
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, lc.IDLE_TIMEOUT,
                label=(tag, "idle"))
    script.read(H.SBD_REG_IRQ_STATUS, label=(tag, "irq"))
    solution_reads(script, tag)


def loading_script(kind, phase):
    name, old, new, _ = LOADINGS[kind]
    addr = getattr(H, "SBD_REG_" + name)
    script = loop.Script()
    lr.configure(script)
    lr.prepare_chain(script, CHAIN, lc.coefficients(lc.RESET_TAPS, SEED))
    script.write(H.SBD_REG_REFINE, H.SBD_RST_REFINE)
    script.write(addr, old)
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_SINGLE | CHAIN << H.SBD_SEQ_CTRL_CHAIN_SHIFT)

    # The same capture three times: untouched, written while it solves, and the next one
    first = (script.cycle + 4096) & ~15
    stopped_run(script, "before", first)
    stopped_run(script, "written", first + SPACING, (addr, new),
                REFINE_AT if phase == "refine" else 0)
    stopped_run(script, "next", first + 2 * SPACING)
    script.read(addr, MAX32, new)
    return script


# Read-back decoding

def solutions(group):
    """dc and x0 of a run as complex values."""
    items = lc.join_words(group["words"][H.SBD_MEM_SOLUTION], 2)
    values = np.array([lc.solution_value((lc.signed(item, 28), lc.signed(item >> 28, 28),
                                          (item >> 56) & 63)) for item in items])
    return {"dc": values[:am.COLUMNS], "x0": values[am.COLUMNS:]}


def relative(got, want):
    return float(np.linalg.norm(got - want) / np.linalg.norm(want))


def db(value):
    return 20 * math.log10(max(value, 1e-30))


def check_run(check, tag, regs):
    bits = regs["irq"] & li.ENGINE
    check(f"{tag}/no_event", bits == 0, li.names(bits))


def check_loading(kind, phase):
    name, old, new, item = LOADINGS[kind]
    other_item = "dc" if item == "x0" else "x0"

    def analyse(groups, check, folder):
        systems = {tag: ls.accumulated(groups[tag]) for tag in ("before", "written", "next")}
        for tag in systems:
            check_run(check, tag, groups[tag]["regs"])
        A, b = systems["before"]
        same = all(np.array_equal(A, systems[tag][0]) and np.array_equal(b, systems[tag][1])
                   for tag in ("written", "next"))
        check("same_capture", same, "" if same else "A or b differ between the runs")

        # The write lands in the step and phase it is meant for
        regs, cycles = groups["written"]["regs"], groups["written"]["cycles"]
        written = regs["written_in"]
        check("written/in_solve", written & (H.SBD_SEQ_STATUS_BUSY | H.SBD_SEQ_STATUS_STEP_MASK)
              == H.SBD_SEQ_STATUS_BUSY | H.SBD_STEP_SOLVE, f"SEQ_STATUS {written:08x}")
        into = cycles["written_in"] - cycles["solve"]
        left = cycles["generate"] - cycles["written_in"]
        print(f"  info written/timing write {into} cycles into solve, solve ends about "
              f"{left} cycles later")
        if phase == "refine":
            check("written/in_refinement", into >= REFINE_AT and left >= SOLVE_LEFT,
                  f"{into} cycles into solve, {left} cycles before generate")

        # Model solutions of the common system with both values of the register
        if item == "x0":
            reference = {value: am.solve_reference(A, b, value) for value in (old, new)}
        else:
            reference = {value: am.refined_reference(A, b, value) for value in (old, new)}
        apart = relative(reference[new], reference[old])
        check("model/values_apart", apart > 1e-3,
              f"the two model solutions differ by {db(apart):.1f} dB")
        found = {tag: solutions(groups[tag]) for tag in ("before", "written", "next")}
        for tag, used, unused in (("before", old, new), ("written", old, new),
                                  ("next", new, old)):
            value = found[tag][item]
            errors = {used: relative(value, reference[used]),
                      unused: relative(value, reference[unused])}
            check(f"{tag}/{item}_follows_{name.lower()}_{used}",
                  errors[used] * 4 < errors[unused],
                  f"{item} against the model with {name} {used}: {db(errors[used]):.1f} dB, "
                  f"with {unused}: {db(errors[unused]):.1f} dB")
            if item == "x0":
                scale = am.diagonal_scale(A)
                scaled = scale[:, None] * A * scale[None, :]
                kappa = np.linalg.cond(scaled + used * 2.0 ** -15 * np.eye(am.COLUMNS))
                check(f"{tag}/x0_accuracy", errors[used] <= kappa * 2 ** -15,
                      f"{errors[used]:.3g}, limit kappa 2^-15 = {kappa * 2 ** -15:.3g}")

        # The run written while it solved is the untouched run bit for bit
        for part in (item, other_item):
            got, want = found["written"][part], found["before"][part]
            check(f"written/{part}_unchanged", np.array_equal(got, want),
                  lc.first_difference(got, want))
        changed = not np.array_equal(found["next"][item], found["before"][item])
        check(f"next/{item}_changed", changed, "" if changed else "same as before the write")
    return analyse


# Solution after a pivot failure

PIVOT_CHAIN = li.PIVOT_CHAIN
PIVOT_SEED = 121


def pivot_script():
    script = loop.Script()
    lr.configure(script)
    lr.prepare_chain(script, CHAIN, lc.coefficients(lc.RESET_TAPS, SEED))
    lr.prepare_chain(script, PIVOT_CHAIN, lc.coefficients(lc.RESET_TAPS, PIVOT_SEED))
    script.write(H.SBD_REG_REFINE, H.SBD_RST_REFINE)

    # A solve that leaves dc and x0 behind
    tag = "solved"
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_SINGLE | CHAIN << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
    stopped_run(script, tag, (script.cycle + 4096) & ~15)

    # Then a pivot failure on the low-level chain
    tag = "pivot"
    script.write(H.SBD_REG_LOW_POWER, 0)
    li.arm(script, H.SBD_IRQ_PIVOT_FAIL)
    li.single(script, tag, PIVOT_CHAIN)
    li.finish(script, tag, PIVOT_CHAIN)
    script.read(H.SBD_REG_IRQ_STATUS, label=(tag, "irq"))
    lc.read_memory(script, PIVOT_CHAIN, H.SBD_MEM_ACC, 6 * lc.ACC_ITEMS, tag)
    lc.read_memory(script, PIVOT_CHAIN, H.SBD_MEM_SOLUTION, 2 * lc.SOLUTION_ITEMS, tag)
    script.write(H.SBD_REG_LOW_POWER, H.SBD_RST_LOW_POWER)
    return script


def check_pivot(script):
    def analyse(groups, check, folder):
        group = groups["solved"]
        check_run(check, "solved", group["regs"])
        A, b = ls.accumulated(group)
        found = solutions(group)
        for item in ("dc", "x0"):
            nonzero = int(np.count_nonzero(found[item]))
            check(f"solved/{item}_nonzero", nonzero == am.COLUMNS,
                  f"{nonzero} of {am.COLUMNS} items non-zero")
        error = relative(found["x0"], am.solve_reference(A, b, lc.LOADING))
        print(f"  info solved/x0 {db(error):.1f} dB against the model")

        group = groups["pivot"]
        regs = group["regs"]
        bits = regs["irq"] & li.ENGINE
        check("pivot/pivot_fail", bits == H.SBD_IRQ_PIVOT_FAIL, li.names(bits))
        A, _ = ls.accumulated(group)
        empty = int(np.sum(np.real(np.diag(A)) <= 0))
        check("pivot/empty_columns", empty > 0, f"{empty} diagonal entries of A not positive")
        words = group["words"][H.SBD_MEM_SOLUTION]
        half = 2 * am.COLUMNS
        for item, part in (("dc", words[:half]), ("x0", words[half:])):
            wrong = [index for index, word in enumerate(part) if word]
            check(f"pivot/{item}_zero", len(part) == half and not wrong,
                  f"{len(wrong)} of {half} words non-zero" if wrong else "")
    return analyse


CASES = {f"{kind}_{phase}": (lambda kind=kind, phase=phase: loading_script(kind, phase),
                             lambda script, kind=kind, phase=phase: check_loading(kind, phase))
         for kind in LOADINGS for phase in PHASES}
CASES["solution_pivot_zero"] = (pivot_script, check_pivot)


def run_case(binary, name):
    make_script, make_checker = CASES[name]
    script = make_script()
    stimulus = li.pivot_stimulus if name == "solution_pivot_zero" else loop.stimulus
    return lc.run_script(binary, name, script, make_checker(script), stimulus)


if __name__ == "__main__":
    sys.exit(lc.main(__doc__, CASES, run_case))
