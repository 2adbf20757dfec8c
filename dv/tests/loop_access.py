#!/usr/bin/env python3
"""Closed-loop case for the engine access rules: what the engine refuses while it runs, and after."""
import sys

import loop
import loop_cases as lc
import loop_irq as li
import loop_reset as lr
from cases_header import load_header

sm = loop.sm
H = load_header()
MAX32 = 0xFFFFFFFF

OWNED = 1
FREE = 2
OTHER_TAPS = 0x01234567
MEMORIES = 7


def chain(chain_index, name):
    return H.SBD_CHAIN_REG(chain_index, getattr(H, "SBD_REG_" + name))


def mem_addr(chain_index, memory, word=0):
    return (chain_index << H.SBD_MEM_ADDR_CHAIN_SHIFT | memory << H.SBD_MEM_ADDR_MEM_SHIFT
            | word)


def idle_rules(script):
    """Rules that hold with the engine idle."""
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START | H.SBD_SEQ_CMD_INIT, err=True)
    script.read(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0)

    # Memory numbers above 6, and writes to anything but the current coefficients
    script.write(H.SBD_REG_MEM_ADDR, mem_addr(OWNED, MEMORIES, 3))
    script.read(H.SBD_REG_MEM_DATA, err=True)
    script.write(H.SBD_REG_MEM_DATA, 0, err=True)
    script.read(H.SBD_REG_MEM_ADDR, MAX32, mem_addr(OWNED, MEMORIES, 3))
    for memory in range(MEMORIES):
        if memory == H.SBD_MEM_COEF:
            continue
        script.write(H.SBD_REG_MEM_ADDR, mem_addr(OWNED, memory, 5))
        script.write(H.SBD_REG_MEM_DATA, 0, err=True)
        script.read(H.SBD_REG_MEM_ADDR, MAX32, mem_addr(OWNED, memory, 5))

    # Every memory readable, and an accepted access steps the word
    for memory in range(MEMORIES):
        script.write(H.SBD_REG_MEM_ADDR, mem_addr(OWNED, memory, 2))
        script.read(H.SBD_REG_MEM_DATA)
        script.read(H.SBD_REG_MEM_ADDR, MAX32, mem_addr(OWNED, memory, 3))


def busy_rules(script, coef_word):
    """Writes refused because the engine runs or owns the chain, the same writes taken elsewhere."""
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START, err=True)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_INIT, err=True)
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_CTRL_MODE_MASK, err=True)
    running = H.SBD_SEQ_STATUS_BUSY | OWNED << H.SBD_SEQ_STATUS_CHAIN_SHIFT | H.SBD_STEP_CORRELATE
    status_mask = H.SBD_SEQ_STATUS_BUSY | H.SBD_SEQ_STATUS_CHAIN_MASK | H.SBD_SEQ_STATUS_STEP_MASK
    script.read(H.SBD_REG_SEQ_STATUS, status_mask, running, label=("busy", "running"))

    # Owned chain: bypass may be set, taps, shift, gain limit, tables and coefficients not
    script.write(chain(OWNED, "ACT_CTRL"), H.SBD_ACT_CTRL_BYPASS)
    script.write(chain(OWNED, "ACT_TAPS"), OTHER_TAPS, err=True)
    script.read(chain(OWNED, "ACT_TAPS"), MAX32, H.SBD_RST_ACT_TAPS)
    script.write(chain(OWNED, "ACT_CTRL"), H.SBD_ACT_CTRL_BYPASS | 1 << H.SBD_ACT_CTRL_SHIFT_SHIFT,
                 err=True)
    script.read(chain(OWNED, "ACT_CTRL"), MAX32, H.SBD_ACT_CTRL_BYPASS)
    script.write(chain(OWNED, "GAIN_LIMIT"), 20000, err=True)
    script.read(chain(OWNED, "GAIN_LIMIT"), MAX32, H.SBD_RST_GAIN_LIMIT)
    script.write(H.SBD_REG_TBL_ADDR, OWNED << H.SBD_TBL_ADDR_CHAIN_SHIFT | 5)
    script.write(H.SBD_REG_TBL_SLOPE, 0x00010001, err=True)
    script.read(H.SBD_REG_TBL_ADDR, MAX32, OWNED << H.SBD_TBL_ADDR_CHAIN_SHIFT | 5)
    loaded = H.SBD_ACT_STATUS_LOADED0 | H.SBD_ACT_STATUS_LOADED1
    script.read(chain(OWNED, "ACT_STATUS"), loaded, loaded)
    script.write(H.SBD_REG_MEM_ADDR, mem_addr(OWNED, H.SBD_MEM_COEF))
    script.write(H.SBD_REG_MEM_DATA, 0, err=True)
    script.read(H.SBD_REG_MEM_ADDR, MAX32, mem_addr(OWNED, H.SBD_MEM_COEF))
    script.read(H.SBD_REG_MEM_DATA, MAX32, coef_word)
    script.read(H.SBD_REG_MEM_ADDR, MAX32, mem_addr(OWNED, H.SBD_MEM_COEF, 1))
    script.write(H.SBD_REG_MEM_ADDR, mem_addr(OWNED, H.SBD_MEM_PREV))
    script.read(H.SBD_REG_MEM_DATA)
    script.read(H.SBD_REG_MEM_ADDR, MAX32, mem_addr(OWNED, H.SBD_MEM_PREV, 1))

    # Another chain meanwhile
    script.write(chain(FREE, "GAIN_LIMIT"), 20000)
    script.read(chain(FREE, "GAIN_LIMIT"), MAX32, 20000)
    script.write(chain(FREE, "GAIN_LIMIT"), H.SBD_RST_GAIN_LIMIT)
    script.write(H.SBD_REG_TBL_ADDR, FREE << H.SBD_TBL_ADDR_CHAIN_SHIFT)
    script.write(H.SBD_REG_TBL_SLOPE, 0)
    script.read(H.SBD_REG_TBL_ADDR, MAX32, FREE << H.SBD_TBL_ADDR_CHAIN_SHIFT | 1)
    script.write(chain(FREE, "ACT_TAPS"), OTHER_TAPS)
    script.read(chain(FREE, "ACT_TAPS"), MAX32, OTHER_TAPS)
    script.write(chain(FREE, "ACT_TAPS"), H.SBD_RST_ACT_TAPS)
    script.write(H.SBD_REG_MEM_ADDR, mem_addr(FREE, H.SBD_MEM_COEF))
    script.write(H.SBD_REG_MEM_DATA, 0x12345)
    script.write(H.SBD_REG_MEM_ADDR, mem_addr(FREE, H.SBD_MEM_COEF))
    script.read(H.SBD_REG_MEM_DATA, MAX32, 0x12345)
    script.read(H.SBD_REG_SEQ_STATUS, status_mask, running, label=("busy", "still_running"))


def start_correlate(script):
    script.write(H.SBD_REG_IRQ_STATUS, MAX32)
    script.write(H.SBD_REG_SEQ_CTRL, H.SBD_SEQ_MODE_SINGLE | OWNED << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_START)
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_STEP_MASK, H.SBD_STEP_CORRELATE,
                lc.ITER_TIMEOUT, label=("busy", "correlate"))


def refused_read_script():
    """Reads of the engine memories that are refused while the engine runs."""
    script = loop.Script()
    lr.configure(script)
    lr.prepare_chain(script, OWNED, lc.coefficients(lc.RESET_TAPS, 50))
    start_correlate(script)
    for memory in (H.SBD_MEM_Z, H.SBD_MEM_Y, H.SBD_MEM_ACC, H.SBD_MEM_PENDING,
                   H.SBD_MEM_SOLUTION):
        script.write(H.SBD_REG_MEM_ADDR, mem_addr(OWNED, memory, 4))
        script.read(H.SBD_REG_MEM_DATA, MAX32, 0, err=True)
        script.read(H.SBD_REG_MEM_ADDR, MAX32, mem_addr(OWNED, memory, 4))
    script.read(H.SBD_REG_SEQ_STATUS, label=("busy", "still_running"))
    return script


def check_refused_read(groups, check, folder):
    regs = groups["busy"]["regs"]
    for name in ("correlate", "still_running"):
        check(f"busy/{name}", regs[name] & H.SBD_SEQ_STATUS_STEP_MASK == H.SBD_STEP_CORRELATE,
              f"SEQ_STATUS {regs[name]:08x}")


def access_script():
    script = loop.Script()
    lr.configure(script)
    coef = lc.coefficients(lc.RESET_TAPS, 50)
    lr.prepare_chain(script, OWNED, coef)
    coef_word = int(lc.am.parts(coef)[0][0]) & MAX32
    idle_rules(script)

    # Correlate: the chain is owned and its coefficients are in use
    start_correlate(script)
    busy_rules(script, coef_word)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_STOP)
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, lc.ITER_TIMEOUT,
                label=("busy", "stopped"))

    # Idle again: the refused writes are taken
    script.write(chain(OWNED, "ACT_TAPS"), OTHER_TAPS)
    script.read(chain(OWNED, "ACT_TAPS"), MAX32, OTHER_TAPS)
    script.write(chain(OWNED, "ACT_TAPS"), H.SBD_RST_ACT_TAPS)
    script.write(chain(OWNED, "GAIN_LIMIT"), 20000)
    script.read(chain(OWNED, "GAIN_LIMIT"), MAX32, 20000)
    script.write(chain(OWNED, "GAIN_LIMIT"), H.SBD_RST_GAIN_LIMIT)
    script.write(H.SBD_REG_MEM_ADDR, mem_addr(OWNED, H.SBD_MEM_COEF))
    script.write(H.SBD_REG_MEM_DATA, coef_word)
    script.read(H.SBD_REG_MEM_ADDR, MAX32, mem_addr(OWNED, H.SBD_MEM_COEF, 1))
    script.read(chain(OWNED, "ACT_STATUS"), H.SBD_ACT_STATUS_LOADED0 | H.SBD_ACT_STATUS_LOADED1,
                0)

    # Initialise loads both banks again and ignores a stop
    script.write(H.SBD_REG_SEQ_CTRL, OWNED << H.SBD_SEQ_CTRL_CHAIN_SHIFT)
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_INIT)
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_STEP_MASK, H.SBD_STEP_INIT,
                lc.STEP_TIMEOUT, label=("init", "step"))
    script.write(H.SBD_REG_SEQ_CMD, H.SBD_SEQ_CMD_STOP)
    script.read(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_STOP | H.SBD_SEQ_STATUS_STEP_MASK,
                H.SBD_STEP_INIT, label=("init", "stop_ignored"))
    script.wait(H.SBD_REG_SEQ_STATUS, H.SBD_SEQ_STATUS_BUSY, 0, lc.STEP_TIMEOUT,
                label=("init", "idle"))
    script.read(chain(OWNED, "ACT_STATUS"), H.SBD_ACT_STATUS_PENDING | H.SBD_ACT_STATUS_LOADED0
                | H.SBD_ACT_STATUS_LOADED1, H.SBD_ACT_STATUS_LOADED0 | H.SBD_ACT_STATUS_LOADED1,
                label=("init", "act_status"))
    script.read(H.SBD_REG_IRQ_STATUS, label=("init", "irq"))
    return script


def check_access(groups, check, folder):
    # Every value and pslverr above is compared by the bench as it is read
    regs = groups["busy"]["regs"]
    check("busy/correlate", regs["correlate"] & H.SBD_SEQ_STATUS_STEP_MASK
          == H.SBD_STEP_CORRELATE, f"SEQ_STATUS {regs['correlate']:08x}")
    irq = groups["init"]["regs"]["irq"] & li.ENGINE
    failures = H.SBD_IRQ_SKIPPED | H.SBD_IRQ_PIVOT_FAIL | H.SBD_IRQ_ALIGN_FAIL | H.SBD_IRQ_ROLLBACK
    check("init/no_failure", not irq & failures, li.names(irq))


CASES = {
    "engine_access_rules": (access_script, check_access),
    "engine_refused_read": (refused_read_script, check_refused_read),
}


if __name__ == "__main__":
    sys.exit(lc.main(__doc__, CASES))
