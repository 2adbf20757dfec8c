"""Every register reached through the offsets and field names of the C register header."""
import os
import re
from types import SimpleNamespace

import numpy as np

from cases_directed import Case, MAX32, load_tables, const_tables, IDENTITY
from cases_stream import CHAINS, LANES, Program

HEADER = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "include",
                      "sbd_regs.h")

# Per-chain offsets are the ones the header places under SBD_CHAIN_REG
CHAIN_NAMES = ("CFR_CTRL", "CFR_THR1", "CFR_THR2", "CFR_GAIN1", "CFR_GAIN2", "CFR_DROP1",
               "CFR_DROP2", "CFR_RESID", "ACT_CTRL", "ACT_TAPS", "ACT_STATUS", "COMMIT_BEAT",
               "COMMIT", "GAIN_LIMIT")

# MEM_DATA reads an engine memory, which the model does not hold
SKIPPED = ("MEM_DATA",)


def load_header(path=HEADER):
    """Every #define of the header as a Python value or function, by its C name.

    Macros are evaluated in file order, so a define may use the ones above it.
    The unsigned suffix and cast are dropped, which leaves plain integer
    arithmetic for every expression the header uses.
    """
    with open(path) as handle:
        text = handle.read().replace("\\\n", " ")
    text = re.sub(r"/\*.*?\*/", "", text, flags=re.S)
    names = {"__builtins__": {}}
    for line in text.splitlines():
        match = re.match(r"\s*#define\s+(\w+)(\(([\w\s,]*)\))?\s+(.+)$", line)
        if not match:
            continue
        name, params, body = match.group(1), match.group(3), match.group(4).strip()
        body = re.sub(r"\(unsigned\)", "", body)
        body = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)[uU]\b", r"\1", body)
        if params is not None:
            names[name] = eval(f"lambda {params}: {body}", names)
        else:
            names[name] = eval(body, names)
    del names["__builtins__"]
    return SimpleNamespace(**names)


def header_offsets():
    """Register offsets as software sees them, from the header."""
    h = load_header()
    offsets = {name[len("SBD_REG_"):]: value for name, value in vars(h).items()
               if name.startswith("SBD_REG_") and isinstance(value, int)}
    for k in range(4):
        offsets[f"FARROW{k}"] = h.SBD_REG_FARROW(k)
    return offsets, h.SBD_CHAIN_BASE, h.SBD_CHAIN_STRIDE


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


# Field write and read-back

def field_values(mask):
    """Values that fill a field, clear it, and walk a one and a zero through it."""
    shift = (mask & -mask).bit_length() - 1
    width = mask.bit_length() - shift
    full = (1 << width) - 1
    values = [full, 0, 1, full ^ 1, 0x5555_5555 & full, 0xAAAA_AAAA & full]
    return [(value << shift) & mask for value in dict.fromkeys(values)]


def rw_field_case(case, addr, fields, limit=None, clear=0):
    """Write every field alone and all together, and read each value back.

    fields are the header masks of the writable bits. The other bits are
    written as ones and must read as zero, except the bits in clear, which
    belong to fields with rules of their own. limit is the largest accepted
    value, above which the write must be refused and change nothing.
    """
    every = 0
    for mask in fields:
        every |= mask
    fill = MAX32 & ~every & ~clear
    last = None
    for mask in fields:
        for value in field_values(mask):
            if limit is not None and value > limit:
                case.write(addr, value | fill, err=True)
                if last is not None:
                    case.read(addr, last)
                continue
            case.write(addr, value | fill)
            case.read(addr, value)
            last = value
    pattern = every if limit is None else min(every, limit)
    case.write(addr, pattern | fill)
    case.read(addr, pattern)
    return pattern


def header_fields():
    """Every writable field written and read back through the header's names."""
    h = load_header()
    case = Case(2700, 21)
    chain_reg = h.SBD_CHAIN_REG

    # Global registers
    rw_field_case(case, h.SBD_REG_IRQ_ENABLE, [h.SBD_IRQ_MASK])
    case.write(h.SBD_REG_IRQ_ENABLE, 0)
    rw_field_case(case, h.SBD_REG_TBL_ADDR, [h.SBD_TBL_ADDR_ENTRY_MASK,
                                             h.SBD_TBL_ADDR_TABLE_MASK,
                                             h.SBD_TBL_ADDR_CHAIN_MASK])
    rw_field_case(case, h.SBD_REG_TBL_GAIN, [h.SBD_TBL_I_MASK, h.SBD_TBL_Q_MASK])
    case.tbl_gain = h.SBD_TBL_I_MASK | h.SBD_TBL_Q_MASK
    rw_field_case(case, h.SBD_REG_PULSE_ADDR, [h.SBD_PULSE_ADDR_TAP_MASK,
                                               h.SBD_PULSE_ADDR_CHAIN_MASK])

    # Table address steps entry, then table, and stays in its chain
    for chain in range(CHAINS):
        last = (h.SBD_TBL_ADDR_ENTRY_MASK | h.SBD_TBL_ADDR_TABLE_MASK)
        case.write(h.SBD_REG_TBL_ADDR, last | chain << h.SBD_TBL_ADDR_CHAIN_SHIFT)
        case.write(h.SBD_REG_TBL_SLOPE, 0x1234 << h.SBD_TBL_I_SHIFT | 0x4321 << h.SBD_TBL_Q_SHIFT)
        case.read(h.SBD_REG_TBL_ADDR, chain << h.SBD_TBL_ADDR_CHAIN_SHIFT)
        case.read(chain_reg(chain, h.SBD_REG_ACT_STATUS), h.SBD_ACT_STATUS_LOADED1)
    entry = h.SBD_TBL_ADDR_ENTRY_MASK >> h.SBD_TBL_ADDR_ENTRY_SHIFT
    case.write(h.SBD_REG_TBL_ADDR, 2 << h.SBD_TBL_ADDR_CHAIN_SHIFT
               | 5 << h.SBD_TBL_ADDR_TABLE_SHIFT | entry << h.SBD_TBL_ADDR_ENTRY_SHIFT)
    case.write(h.SBD_REG_TBL_SLOPE, MAX32)
    case.read(h.SBD_REG_TBL_ADDR, 2 << h.SBD_TBL_ADDR_CHAIN_SHIFT | 6 << h.SBD_TBL_ADDR_TABLE_SHIFT)
    case.read(h.SBD_REG_TBL_SLOPE, MAX32)

    # Pulse taps written through the tap field, then read back from the start
    for chain in range(CHAINS):
        tap = h.SBD_PULSE_ADDR_TAP_MASK >> h.SBD_PULSE_ADDR_TAP_SHIFT
        case.write(h.SBD_REG_PULSE_ADDR, chain << h.SBD_PULSE_ADDR_CHAIN_SHIFT | tap)
        values = [(0x7FFF - chain) << h.SBD_PULSE_I_SHIFT | (0x8000 + chain) << h.SBD_PULSE_Q_SHIFT,
                  (0x0101 * chain) << h.SBD_PULSE_I_SHIFT | 0xFFFF << h.SBD_PULSE_Q_SHIFT]
        for value in values:
            case.write(h.SBD_REG_PULSE_DATA, value)
        case.read(h.SBD_REG_PULSE_ADDR, chain << h.SBD_PULSE_ADDR_CHAIN_SHIFT | 1)
        case.write(h.SBD_REG_PULSE_ADDR, chain << h.SBD_PULSE_ADDR_CHAIN_SHIFT | tap)
        for value in values:
            case.read(h.SBD_REG_PULSE_DATA, value)

    # Chain registers
    for chain in range(CHAINS):
        for name in ("CFR_THR1", "CFR_THR2", "CFR_GAIN1", "CFR_GAIN2"):
            addr = chain_reg(chain, getattr(h, "SBD_REG_" + name))
            rw_field_case(case, addr, [h.SBD_CFR_VALUE_MASK])
            reset = h.SBD_RST_CFR_THR if "THR" in name else h.SBD_RST_CFR_GAIN
            case.write(addr, reset)
            case.read(addr, reset)

        # Window only while both stages are off, enables alone at any time
        ctrl = chain_reg(chain, h.SBD_REG_CFR_CTRL)
        for value in field_values(h.SBD_CFR_CTRL_WIN_MASK):
            case.write(ctrl, value | ~(h.SBD_CFR_CTRL_WIN_MASK | h.SBD_CFR_CTRL_EN1
                                       | h.SBD_CFR_CTRL_EN2))
            case.read(ctrl, value)
        window = 2 << h.SBD_CFR_CTRL_WIN_SHIFT
        case.write(ctrl, window)
        for enables in (h.SBD_CFR_CTRL_EN1, h.SBD_CFR_CTRL_EN2,
                        h.SBD_CFR_CTRL_EN1 | h.SBD_CFR_CTRL_EN2, 0):
            case.write(ctrl, window | enables)
            case.read(ctrl, window | enables)
        case.write(ctrl, h.SBD_RST_CFR_CTRL)
        case.read(ctrl, h.SBD_RST_CFR_CTRL)

        # Shift and taps only in bypass, every change marks both banks not loaded
        act = chain_reg(chain, h.SBD_REG_ACT_CTRL)
        for value in field_values(h.SBD_ACT_CTRL_SHIFT_MASK):
            case.write(act, value | h.SBD_ACT_CTRL_BYPASS
                       | ~(h.SBD_ACT_CTRL_SHIFT_MASK | h.SBD_ACT_CTRL_BYPASS))
            case.read(act, value | h.SBD_ACT_CTRL_BYPASS)
        case.write(act, h.SBD_RST_ACT_CTRL)
        case.read(chain_reg(chain, h.SBD_REG_ACT_STATUS), 0)
        taps = chain_reg(chain, h.SBD_REG_ACT_TAPS)
        for table in range(8):
            for tap in range(h.SBD_ACT_TAPS_TAP_MASK + 1):
                value = (tap << h.SBD_ACT_TAPS_DATA_SHIFT(table)
                         | (h.SBD_ACT_TAPS_TAP_MASK - tap) << h.SBD_ACT_TAPS_INDEX_SHIFT(table))
                case.write(taps, value)
                case.read(taps, value)
        case.write(taps, h.SBD_RST_ACT_TAPS)
        case.read(taps, h.SBD_RST_ACT_TAPS)

        beat = chain_reg(chain, h.SBD_REG_COMMIT_BEAT)
        for value in (MAX32, 0, 1 << 31, 0x5A5A5A5A):
            case.write(beat, value)
            case.read(beat, value)

        limit = chain_reg(chain, h.SBD_REG_GAIN_LIMIT)
        for value in (h.SBD_GAIN_LIMIT_MAX, h.SBD_GAIN_LIMIT_MAX + 1, 0, 1, 0x5555):
            refused = value > h.SBD_GAIN_LIMIT_MAX
            case.write(limit, value, err=refused)
            case.read(limit, h.SBD_GAIN_LIMIT_MAX if refused else value)
        case.write(limit, h.SBD_RST_GAIN_LIMIT)
        case.read(limit, h.SBD_RST_GAIN_LIMIT)

    # Counters clear on a write of any value
    for chain in range(CHAINS):
        for name in ("CFR_DROP1", "CFR_DROP2", "CFR_RESID"):
            case.write(chain_reg(chain, getattr(h, "SBD_REG_" + name)), MAX32)
            case.read(chain_reg(chain, getattr(h, "SBD_REG_" + name)), 0)
    for name in ("DISCARD_TDD", "DISCARD_OBS", "DISCARD_CLIP", "DISCARD_LOWPWR",
                 "DISCARD_UNSTEADY"):
        case.write(getattr(h, "SBD_REG_" + name), MAX32)
        case.read(getattr(h, "SBD_REG_" + name), 0)

    # Adaptation engine settings, the engine idle
    seq = h.SBD_REG_SEQ_CTRL
    for mode in (h.SBD_SEQ_MODE_SINGLE, h.SBD_SEQ_MODE_CONTINUOUS, h.SBD_SEQ_MODE_IDLE):
        case.write(seq, mode)
        case.read(seq, mode)
    case.write(seq, h.SBD_SEQ_CTRL_MODE_MASK, err=True)
    case.read(seq, h.SBD_SEQ_MODE_IDLE)
    rw_field_case(case, seq, [h.SBD_SEQ_CTRL_CHAIN_MASK, h.SBD_SEQ_CTRL_MASK_MASK,
                              h.SBD_SEQ_CTRL_ROT_MASK], clear=h.SBD_SEQ_CTRL_MODE_MASK)
    case.write(seq, h.SBD_SEQ_MODE_IDLE)
    rw_field_case(case, h.SBD_REG_RETRY, [h.SBD_RETRY_TRIES_MASK, h.SBD_RETRY_HOLDOFF_MASK])
    rw_field_case(case, h.SBD_REG_REFINE, [0x1F], limit=h.SBD_REFINE_MAX)
    rw_field_case(case, h.SBD_REG_COMMIT_LEAD, [0x1FF], limit=h.SBD_COMMIT_LEAD_MAX)
    rw_field_case(case, h.SBD_REG_MEM_ADDR, [h.SBD_MEM_ADDR_WORD_MASK, h.SBD_MEM_ADDR_MEM_MASK,
                                             h.SBD_MEM_ADDR_CHAIN_MASK])

    # The header has no field masks for these, so the widths come from the register table
    for name, width in (("SETTLE", 16), ("CLIP_MAX", 16), ("LOW_POWER", 32), ("ALIGN_RATIO", 8),
                        ("LOADING", 8), ("MU", 16), ("REFINE_THRESHOLD", 32),
                        ("VERIFY_MARGIN", 16), ("STEADY_RHO", 16)):
        rw_field_case(case, getattr(h, "SBD_REG_" + name), [(1 << width) - 1])
    rw_field_case(case, h.SBD_REG_REFINED_LOADING, [0xFF])

    # Back to the reset values, read at the header's names
    for name in ("SETTLE", "RETRY", "CLIP_MAX", "LOW_POWER", "ALIGN_RATIO", "LOADING", "MU",
                 "REFINE", "REFINE_THRESHOLD", "VERIFY_MARGIN", "COMMIT_LEAD", "STEADY_RHO"):
        addr, value = getattr(h, "SBD_REG_" + name), getattr(h, "SBD_RST_" + name)
        case.write(addr, value)
        case.read(addr, value)
    case.write(h.SBD_REG_REFINED_LOADING, h.SBD_RST_REFINED_LOADING)
    case.read(h.SBD_REG_REFINED_LOADING, h.SBD_RST_REFINED_LOADING)

    # Commit through the lane field swaps the bank, shown in ACT_STATUS
    chain = 3
    first_tables = const_tables(IDENTITY)
    load_tables(case, chain, first_tables)
    case.read(chain_reg(chain, h.SBD_REG_ACT_STATUS), h.SBD_ACT_STATUS_LOADED1)
    point = case.now + 2 + 40
    case.write(chain_reg(chain, h.SBD_REG_COMMIT_BEAT), point)
    case.write(chain_reg(chain, h.SBD_REG_COMMIT), 2 << h.SBD_COMMIT_LANE_SHIFT)
    case.read(chain_reg(chain, h.SBD_REG_ACT_STATUS),
              h.SBD_ACT_STATUS_PENDING | h.SBD_ACT_STATUS_LOADED1)
    case.read(chain_reg(chain, h.SBD_REG_COMMIT), 0)
    case.skip_to(point + 6)
    case.read(chain_reg(chain, h.SBD_REG_ACT_STATUS),
              h.SBD_ACT_STATUS_BANK | h.SBD_ACT_STATUS_LOADED1)
    case.write(chain_reg(chain, h.SBD_REG_COMMIT), h.SBD_COMMIT_LANE_MASK, err=True)
    case.read(chain_reg(chain, h.SBD_REG_ACT_STATUS),
              h.SBD_ACT_STATUS_BANK | h.SBD_ACT_STATUS_LOADED1)
    case.read(h.SBD_REG_IRQ_STATUS, 0)

    if case.now >= case.cycles:
        raise AssertionError(f"header field case needs {case.now} cycles")
    return case.finish()


def gain_limit_upper():
    """Bits above the GAIN_LIMIT field are dropped before the limit check."""
    h = load_header()
    case = Case(160, 22)
    for chain in range(CHAINS):
        limit = h.SBD_CHAIN_REG(chain, h.SBD_REG_GAIN_LIMIT)
        case.write(limit, 0x5555)
        case.write(limit, 1 << (16 + chain))
        case.read(limit, 0)
        case.write(limit, (1 << (16 + chain)) | 0x8000, err=True)
        case.read(limit, 0)
    return case.finish()


CASES = [
    ("dir_header_map", header_map),
    ("dir_header_fields", header_fields),
    ("dir_gain_limit_upper", gain_limit_upper),
]
