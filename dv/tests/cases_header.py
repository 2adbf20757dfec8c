"""Every register reached through the offsets of the C register header."""
import os
import re

import numpy as np

import sbd_model as sm
from cases_stream import CHAINS, LANES, Program

HEADER = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "include",
                      "sbd_regs.h")

# Per-chain offsets are the ones the header places under SBD_CHAIN_REG
CHAIN_NAMES = ("CFR_CTRL", "CFR_THR1", "CFR_THR2", "CFR_GAIN1", "CFR_GAIN2", "CFR_DROP1",
               "CFR_DROP2", "CFR_RESID", "ACT_CTRL", "ACT_TAPS", "ACT_STATUS", "COMMIT_BEAT",
               "COMMIT", "GAIN_LIMIT")

# MEM_DATA reads an engine memory, which the model does not hold
SKIPPED = ("MEM_DATA",)


def header_offsets():
    """Register offsets as software sees them, read from the header text."""
    offsets = {}
    with open(HEADER) as handle:
        text = handle.read()
    for name, value in re.findall(r"#define SBD_REG_(\w+)\s+(0x[0-9A-Fa-f]+)u", text):
        offsets[name] = int(value, 16)
    farrow = re.search(r"#define SBD_REG_FARROW\(k\)\s+\((0x[0-9A-Fa-f]+)u \+ 4u", text)
    for k in range(4):
        offsets[f"FARROW{k}"] = int(farrow.group(1), 16) + 4 * k
    base = int(re.search(r"#define SBD_CHAIN_BASE\s+(0x[0-9A-Fa-f]+)u", text).group(1), 16)
    stride = int(re.search(r"#define SBD_CHAIN_STRIDE\s+(0x[0-9A-Fa-f]+)u", text).group(1), 16)
    return offsets, base, stride


def header_map():
    """Reset values of every register, read at the header's addresses."""
    offsets, base, stride = header_offsets()
    missing = [name for name in CHAIN_NAMES if name not in offsets]
    if missing or len(offsets) < 50:
        raise AssertionError(f"header lacks registers: {missing}, {len(offsets)} found")
    program = Program()
    for name, offset in sorted(offsets.items(), key=lambda item: item[1]):
        if name in SKIPPED:
            continue
        if name in CHAIN_NAMES:
            for chain in range(CHAINS):
                program.read(base + chain * stride + offset)
        else:
            program.read(offset)
    cycles = program.cycle + 2
    valid = np.zeros((cycles, CHAINS), bool)
    data = np.zeros((cycles, CHAINS, LANES, 2), np.int64)
    return valid, data, program.cmds, []


CASES = [
    ("dir_header_map", header_map),
]
