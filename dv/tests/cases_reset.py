"""Reset in traffic with the CFR and the actuator in each of their states."""
import numpy as np

from cases_directed import (ACT_CTRL, ACT_STATUS, CFR_CTRL, CFR_DROP1, CFR_THR1, CFR_THR2, CHAINS,
                            COMMIT, COMMIT_BEAT, DP_LAT, LANES, MAX32, PULSE_ADDR, PULSE_DATA,
                            TBL_ADDR, TBL_GAIN, TBL_SLOPE, Case, cfr_pulse, cfr_setup,
                            load_pulse, reg, require, word)
from cases_header import load_header
from cases_registers import finish_trimmed

H = load_header()

# Stage 1 allocates block j in cycle 2j + 37 and stage 2 in 2j + 105
ALLOC1 = 37
ALLOC2 = 105
NAME_OFS = 137

# Noise radius that keeps every sample in table entry 0, and a second entry
# for the CFR pulses that rise above it
RADIUS = 4000
ENTRIES_LOADED = 2


# Registers before and after a reset

def dirty_registers(case):
    """Non-reset values in the registers that no rule ties to the datapath state."""
    case.write(H.SBD_REG_IRQ_ENABLE, H.SBD_IRQ_MASK)
    case.write(H.SBD_REG_SETTLE, 77)
    case.write(H.SBD_REG_RETRY, 0x00100001)
    case.write(H.SBD_REG_MU, 0x1234)
    case.write(H.SBD_REG_COMMIT_LEAD, 200)
    case.write(H.SBD_REG_MEM_ADDR, 0x2A1234)
    case.write(H.SBD_REG_SEQ_CTRL, 0x5F30)
    for chain in range(CHAINS):
        case.write(H.SBD_CHAIN_REG(chain, H.SBD_REG_GAIN_LIMIT), 1000 + chain)
        case.write(H.SBD_CHAIN_REG(chain, H.SBD_REG_COMMIT_BEAT), 0xDEAD0000 + chain)
        case.write(H.SBD_CHAIN_REG(chain, H.SBD_REG_CFR_GAIN2), 20000)


def reset_reads(case):
    """Every register with a reset value reads it, the first one in the first cycle after reset."""
    case.read(H.SBD_REG_IRQ_STATUS, 0)
    case.read(H.SBD_REG_IRQ_ENABLE, 0)
    for name in ("TBL_ADDR", "TBL_GAIN", "TBL_SLOPE", "PULSE_ADDR", "SEQ_CTRL", "SEQ_STATUS",
                 "MEM_ADDR", "DISCARD_TDD", "DISCARD_OBS", "DISCARD_CLIP", "DISCARD_LOWPWR",
                 "DISCARD_UNSTEADY"):
        case.read(getattr(H, "SBD_REG_" + name), 0)
    for name in ("SETTLE", "RETRY", "MU", "COMMIT_LEAD"):
        case.read(getattr(H, "SBD_REG_" + name), getattr(H, "SBD_RST_" + name))
    chain_resets = [("CFR_CTRL", H.SBD_RST_CFR_CTRL), ("CFR_THR1", H.SBD_RST_CFR_THR),
                    ("CFR_THR2", H.SBD_RST_CFR_THR), ("CFR_GAIN1", H.SBD_RST_CFR_GAIN),
                    ("CFR_GAIN2", H.SBD_RST_CFR_GAIN), ("CFR_DROP1", 0), ("CFR_DROP2", 0),
                    ("CFR_RESID", 0), ("ACT_CTRL", H.SBD_RST_ACT_CTRL),
                    ("ACT_TAPS", H.SBD_RST_ACT_TAPS), ("ACT_STATUS", 0), ("COMMIT_BEAT", 0),
                    ("GAIN_LIMIT", H.SBD_RST_GAIN_LIMIT)]
    for chain in range(CHAINS):
        for name, value in chain_resets:
            case.read(H.SBD_CHAIN_REG(chain, getattr(H, "SBD_REG_" + name)), value)


def check_bypass_after(case, rst, first, stream=True):
    """Nothing from before the reset comes out, and the bypassed stream is the input after it.

    The comparison stops where the next reset, bypass clear or CFR enable can
    reach back: bypass goes by the beat at the actuator input, 137 cycles on,
    and stage 2 searches 68 beats back with pulses starting 22 beats ahead of
    their peak.
    """
    def check(result):
        require(not result["dac_valid"][rst:first + DP_LAT + 1].any(),
                f"output valid for a beat from before the reset at {rst}")
        ends = [case.cycles - DP_LAT]
        for cmd in case.cmds:
            if cmd[1] <= first:
                continue
            if cmd[0] == "RST":
                ends.append(cmd[1] - DP_LAT)
            elif cmd[0] == "W" and cmd[2] >= 0x100 and cmd[2] & 0xFF == ACT_CTRL:
                ends.append(cmd[1] + 1 - NAME_OFS)
            elif cmd[0] == "W" and cmd[2] >= 0x100 and cmd[2] & 0xFF == CFR_CTRL and cmd[3] & 3:
                ends.append(cmd[1] - 68 - 22)
        if not stream:
            return
        last = min(ends)
        require(last > first + 50, f"no bypassed stream to compare after the reset at {rst}")
        beats = slice(first + 1, last)
        outs = slice(first + 1 + DP_LAT, last + DP_LAT)
        require(np.array_equal(result["dac_data"][outs], case.tdata[beats])
                and result["dac_valid"][outs].all(),
                f"output after the reset at {rst} is not the input")
    case.checks.append(check)


# CFR states

def peak(case, chain, beat, lane, amplitude, angle):
    case.put(chain, 3 * beat + lane, (int(amplitude * np.cos(angle)),
                                     int(amplitude * np.sin(angle))))


def cfr_traffic(case, chain, start, stop, spacing, amplitude, rng):
    """Peaks every spacing beats, in turn on every lane, over noise."""
    for beat in range(start, stop, spacing):
        peak(case, chain, beat, beat % LANES, amplitude * rng.uniform(0.9, 1.1),
             rng.uniform(-np.pi, np.pi))


def cfr_reset(case, rst, length, rng):
    """A reset with blocks in both searches, in an allocation cycle and generators playing."""
    # Block allocated in the first reset cycle, others in the searches and on busy generators
    for chain in (0, 1):
        for beat in (rst - ALLOC1, rst - ALLOC1 + 20, rst - ALLOC1 - 30, rst - ALLOC2 + 10,
                     rst - ALLOC2 - 20, rst - 4):
            peak(case, chain, beat - beat % 2, chain, 18000, rng.uniform(-np.pi, np.pi))
    # The beat in the first cycle after reset is not accepted, peak or not
    peak(case, 0, rst + length, 1, 26000, 0.3)
    case.reset(rst, length)


def cfr_again(case, chain, thr, rng, stop):
    """CFR on again from the kept pulse, with six peaks in a row to need every generator."""
    case.write(reg(chain, CFR_THR1), thr)
    case.write(reg(chain, CFR_CTRL), 0x01)
    start = case.now + 10
    for index in range(6):
        peak(case, chain, start + 2 * index, index % LANES, 16000, rng.uniform(-np.pi, np.pi))
    cfr_traffic(case, chain, start + 40, stop, 11, 14000, rng)


def reset_cfr():
    """Resets while blocks are searched and allocated and generators play, on both stages."""
    case = Case(2300, 41)
    rng = case.rng
    pulse = cfr_pulse()
    for chain in (0, 1):
        load_pulse(case, chain, pulse)
    dirty_registers(case)
    case.noise(range(CHAINS), case.now, case.cycles, RADIUS)

    cfr_setup(case, 0, 0x13, 12000, 10000)
    cfr_setup(case, 1, 0x01, 9000)
    start = case.now + 2
    rst = start + 200
    for chain in (0, 1):
        cfr_traffic(case, chain, start, rst - 140, 9, 17000, rng)
    case.read(reg(0, CFR_DROP1))
    case.skip_to(rst - 20)
    case.read(reg(1, CFR_DROP1))
    cfr_reset(case, rst, 4, rng)
    first = rst + 4

    # Generators free after reset, so pulse writes are taken at once
    reset_reads(case)
    for chain in (0, 1):
        case.write(PULSE_ADDR, chain << 12)
        case.write(PULSE_DATA, word(pulse[0]))
    check_bypass_after(case, rst, first)

    # Second reset a block later than the first, with the stage 2 searches of
    # the first burst still running
    cfr_again(case, 0, 11000, rng, case.now + 300)
    cfr_again(case, 1, 9500, rng, case.now + 300)
    case.write(reg(0, CFR_THR2), 10000)
    case.write(reg(0, CFR_CTRL), 0x03)
    rst2 = case.now + 120
    case.skip_to(rst2 - 4)
    case.read(reg(0, CFR_DROP1))
    cfr_reset(case, rst2 + 1, 1, rng)
    first2 = rst2 + 2
    reset_reads(case)
    check_bypass_after(case, rst2 + 1, first2)

    # Third run to the end, stage 2 as well
    cfr_setup(case, 1, 0x03, 9000, 8000)
    cfr_traffic(case, 1, case.now + 10, case.cycles - DP_LAT - 20, 13, 16000, rng)
    case.skip_to(case.cycles - 30)
    case.read(reg(1, CFR_DROP1))
    case.read(H.SBD_REG_IRQ_STATUS)
    require(case.now < case.cycles, f"CFR reset case needs {case.now} cycles")
    return case.finish()


# Actuator states

def entry_tables(rng):
    """Flat tables, table 0 near unity and small memory terms."""
    tables = []
    for table in range(8):
        if table == 0:
            gain = (int(rng.integers(13000, 19000)), int(rng.integers(-3000, 3000)))
        else:
            gain = (int(rng.integers(-1200, 1200)), int(rng.integers(-1200, 1200)))
        slope = (int(rng.integers(-200, 200)), int(rng.integers(-200, 200)))
        tables.append((gain, slope))
    return tables


def load_entry_tables(case, chain, tables):
    for table, (gain, slope) in enumerate(tables):
        case.write(TBL_ADDR, chain << 12 | table << 6)
        if word(gain) != case.tbl_gain:
            case.write(TBL_GAIN, word(gain))
            case.tbl_gain = word(gain)
        for _ in range(ENTRIES_LOADED):
            case.write(TBL_SLOPE, word(slope))


def commit_at(case, chain, lane, beat, at):
    """COMMIT_BEAT and then COMMIT in cycle at, beat counted from the last reset."""
    case.write(reg(chain, COMMIT_BEAT), beat & MAX32, at=at - 2)
    return case.write(reg(chain, COMMIT), lane, at=at)


def tables_active(case, rng, chains, bypass_off):
    """Load the shadow bank of each chain, swap it in, and clear bypass where asked."""
    for chain in chains:
        load_entry_tables(case, chain, entry_tables(rng))
    point = case.now + 2 * len(chains) + 20
    for chain in chains:
        case.write(reg(chain, COMMIT_BEAT), point - case.epoch)
        case.write(reg(chain, COMMIT), chain % 3)
    case.skip_to(point + 5)
    for chain in bypass_off:
        case.write(reg(chain, ACT_CTRL), 0)


def reset_actuator():
    """Resets with commits pending, a swap at the reset, and bypass switching in flight."""
    case = Case(2500, 42)
    rng = case.rng
    case.noise(range(CHAINS), 0, case.cycles, RADIUS)
    dirty_registers(case)
    case.write(reg(3, ACT_CTRL), 0x01 | 1 << H.SBD_ACT_CTRL_SHIFT_SHIFT)
    case.write(reg(3, ACT_CTRL), 0x01)

    # Tables active on chains 0 to 2, chain 3 still in bypass, new tables in every shadow bank
    tables_active(case, rng, range(CHAINS), (0, 1, 2))
    for chain in range(CHAINS):
        load_entry_tables(case, chain, entry_tables(rng))
    for chain in range(CHAINS):
        case.read(reg(chain, ACT_STATUS), 0b1101)

    # Chain 0 pending far ahead, chain 1 swapping in the first reset cycle,
    # chain 2 swapped just before with its pending flag still set, chain 3 out
    # of bypass with its first table beats in flight
    rst = case.now + 60
    case.write(reg(3, ACT_CTRL), 0, at=rst - 52)
    commit_at(case, 0, 1, rst + 200, rst - 40)
    commit_at(case, 1, 1, rst, rst - 30)
    commit_at(case, 2, 2, rst - 2, rst - 20)
    case.read(reg(2, ACT_STATUS), 0b1111, at=rst - 2)
    case.reset(rst, 3)
    first = rst + 3
    reset_reads(case)
    check_bypass_after(case, rst, first)
    case.skip_to(rst + 210)
    for chain in range(CHAINS):
        case.read(reg(chain, ACT_STATUS), 0)
    case.write(reg(0, ACT_CTRL), 0, err=True)

    # Second reset: a swap in the last cycle before it, a point one beat after
    # it starts, bypass set in traffic and a late commit just before
    tables_active(case, rng, range(CHAINS), range(CHAINS))
    for chain in range(CHAINS):
        load_entry_tables(case, chain, entry_tables(rng))
    rst2 = case.now + 60
    case.write(reg(2, ACT_CTRL), 1, at=rst2 - 32)
    commit_at(case, 0, 0, rst2 - 1 - case.epoch, rst2 - 24)
    commit_at(case, 1, 2, rst2 + 1 - case.epoch, rst2 - 14)
    commit_at(case, 3, 1, 0, rst2 - 2)
    case.reset(rst2, 1)
    first2 = rst2 + 1
    reset_reads(case)
    check_bypass_after(case, rst2, first2)

    # Tables again after the reset, out of bypass to the end
    tables_active(case, rng, (1, 3), (1, 3))
    case.skip_to(case.cycles - 30)
    for chain in range(CHAINS):
        case.read(reg(chain, ACT_STATUS))
    case.read(H.SBD_REG_IRQ_STATUS)
    require(case.now < case.cycles, f"actuator reset case needs {case.now} cycles")
    return case.finish()


def reset_edges():
    """Writes in the last cycle before reset, and a second reset one cycle after the first."""
    case = Case(1200, 43)
    case.noise(range(CHAINS), 0, case.cycles, RADIUS)
    load_pulse(case, 1, cfr_pulse())
    dirty_registers(case)
    for chain in range(CHAINS):
        load_entry_tables(case, chain, entry_tables(case.rng))

    # Access phases in the cycle before reset: a commit, a CFR enable and a clear
    rst = case.now + 20
    case.write(reg(0, COMMIT_BEAT), rst + 30, at=rst - 7)
    case.write(reg(1, CFR_THR1), 3000, at=rst - 5)
    case.write(reg(1, CFR_CTRL), 0x01, at=rst - 3)
    case.write(reg(0, COMMIT), 1, at=rst - 1)
    case.reset(rst, 2)

    # One cycle out of reset, with a beat offered, then reset again
    rst2 = rst + 3
    case.reset(rst2, 1)
    first = rst2 + 1
    reset_reads(case)
    case.skip_to(rst + 40)
    for chain in range(CHAINS):
        case.read(reg(chain, ACT_STATUS), 0)
    check_bypass_after(case, rst, rst + 2, stream=False)
    check_bypass_after(case, rst2, first)

    # Everything works again: tables swapped in, CFR on
    tables_active(case, case.rng, range(CHAINS), range(CHAINS))
    cfr_setup(case, 1, 0x01, 3000)
    case.skip_to(case.cycles - 20)
    for chain in range(CHAINS):
        case.read(reg(chain, ACT_STATUS))
    require(case.now < case.cycles, f"reset edge case needs {case.now} cycles")
    return case.finish()


# Commits cut short by a reset

LATE_BITS = 0xF << H.SBD_IRQ_LATE_COMMIT_SHIFT

# Reset start after the COMMIT write, and its length
COMMIT_RESETS = ((1, 1), (2, 1), (3, 1), (1, 2))


def commit_then_reset(case, chain, lane, beat, gap, length):
    """COMMIT at C for the point (beat, lane), then a reset from C + gap. The request is
    dropped with everything else, so the status reads as after any reset."""
    case.write(H.SBD_REG_IRQ_ENABLE, LATE_BITS)
    case.write(reg(chain, COMMIT_BEAT), beat)
    commit = case.write(reg(chain, COMMIT), lane)
    # Pending and not yet swapped in the setup cycle C + 1
    if gap >= 3:
        case.read(reg(chain, ACT_STATUS), 0b10)
    case.reset(commit + gap, length)

    for k in range(CHAINS):
        case.read(reg(k, ACT_STATUS), 0)
    case.read(H.SBD_REG_IRQ_STATUS, 0)
    case.read(H.SBD_REG_IRQ_ENABLE, 0)
    case.read(reg(chain, COMMIT_BEAT), 0)
    case.write(H.SBD_REG_IRQ_ENABLE, LATE_BITS)
    return commit


def reset_after_late_commit():
    """A reset of one or two cycles, starting one to three cycles after a late commit, on
    every chain."""
    case = Case(1200, 44)
    case.noise(range(CHAINS), 0, case.cycles, RADIUS)
    for chain in range(CHAINS):
        for index, (gap, length) in enumerate(COMMIT_RESETS):
            case.skip_to(case.now + 8)
            passed = case.now - case.epoch - 4
            commit_then_reset(case, chain, (chain + index) % LANES, passed, gap, length)

            # Past the cycle in which LATE_COMMIT would have been seen
            case.skip_to(case.now + 4)
            case.read(reg(chain, ACT_STATUS), 0)
            case.read(H.SBD_REG_IRQ_STATUS, 0)
    return finish_trimmed(case)


def reset_before_commit_point():
    """A reset while a commit waits for its point, between the cycle after the write and
    the point, on every chain."""
    case = Case(6000, 45)
    case.noise(range(CHAINS), 0, case.cycles, RADIUS)
    index = 0
    for chain in range(CHAINS):
        for ahead in (0, 1, 2, 3, 16):
            resets = [(gap, length) for gap, length in COMMIT_RESETS if gap <= max(ahead, 1)]
            if (ahead, 1) not in resets and ahead:
                resets.append((ahead, 1))
            for gap, length in resets:
                # A reset ahead of the commit keeps the point's name small
                case.reset(case.now + 1, 2)
                case.skip_to(case.now + 4)
                point = case.now + 4 + 1 + ahead - case.epoch
                commit_then_reset(case, chain, index % LANES, point, gap, length)
                index += 1

                # The beat counter restarts at the reset, so the point's name comes round again
                case.skip_to(case.epoch + point + 6)
                case.read(reg(chain, ACT_STATUS), 0)
                case.read(H.SBD_REG_IRQ_STATUS, 0)
    return finish_trimmed(case)


CASES = [
    ("reset_cfr", reset_cfr),
    ("reset_actuator", reset_actuator),
    ("reset_edges", reset_edges),
    ("reset_after_late_commit", reset_after_late_commit),
    ("reset_before_commit_point", reset_before_commit_point),
]
