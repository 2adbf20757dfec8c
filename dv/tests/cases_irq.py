"""Every datapath interrupt source of every chain raised, masked, enabled and cleared."""
import numpy as np

from cases_directed import (CFR_CTRL, CFR_THR1, CFR_THR2, ACT_CTRL, COMMIT, COMMIT_BEAT,
                            CHAINS, DP_LAT, IRQ_ENABLE, IRQ_STATUS, TBL_ADDR, TBL_GAIN,
                            TBL_SLOPE, Case, load_cfr_pulse, reg, require, word)

IRQ_MASK = 0x1FFFFF
ACT_SAT, CFR_DROP, CFR_RESID, LATE_COMMIT = 0, 4, 8, 12

# Stage 1 search: a block is allocated 37 cycles after its first beat
DROP_VISIBLE = 38
# Residual and saturation of beat c are visible in cycle c + 149
SAMPLE_VISIBLE = DP_LAT + 1
# Actuator input, relative to the input beat
ACT_INPUT = 136
LATE_VISIBLE = 3


class Source:
    """Reads and writes around one event, with the spec value of irq at each step."""

    def __init__(self, case, bit, companions=0):
        self.case = case
        self.bit = bit
        self.case.write(IRQ_ENABLE, IRQ_MASK & ~(1 << bit) & ~companions)
        self.masked_from = self.case.now

    def check(self, visible):
        """Status seen with the bit masked, then enabled, then cleared by W1C."""
        case, bit = self.case, 1 << self.bit
        case.skip_to(visible + 1)
        self.status_read = case.read(IRQ_STATUS)
        self.status_index = len(case.cmds) - 1
        self.enabled = case.write(IRQ_ENABLE, bit) + 1
        case.write(IRQ_STATUS, IRQ_MASK & ~bit)
        case.read(IRQ_STATUS, bit)
        self.cleared = case.write(IRQ_STATUS, bit) + 1
        case.read(IRQ_STATUS, 0)
        case.write(IRQ_ENABLE, 0)
        self.visible = visible

    def verify(self, result):
        """The event raised its own bit and no bit of another chain, and irq followed enable."""
        status, _ = result["apb"][self.status_index]
        chain = self.bit % 4
        require(status >> self.bit & 1, f"bit {self.bit} not raised: {status:#x}")
        require(status & ~(0x1111 << chain) == 0, f"bit {self.bit} raised others: {status:#x}")
        irq = result["irq"]
        require(not irq[self.masked_from:self.enabled].any(), f"irq with bit {self.bit} masked")
        require(irq[self.enabled:self.cleared].all(), f"irq low with bit {self.bit} enabled")
        require(not irq[self.cleared:self.cleared + 4].any(),
                f"irq stays high after bit {self.bit} is cleared")


def drop_source(case, chain):
    """Two qualified peaks in one stage 1 block, one of them dropped."""
    case.write(reg(chain, CFR_THR1), 4000)
    source = Source(case, CFR_DROP + chain)
    enable = case.write(reg(chain, CFR_CTRL), 0x01)
    block = (enable + 4) // 2
    case.put(chain, 6 * block + 1, (12000, 0))
    case.put(chain, 6 * block + 4, (-3000, 9500))
    case.skip_to(2 * block + 4)
    case.write(reg(chain, CFR_CTRL), 0x00)
    source.check(2 * block + DROP_VISIBLE)
    return source


def resid_source(case, chain):
    """A flat run of samples above the bound, with stage 2 on for two beats in its middle."""
    case.write(reg(chain, CFR_THR2), 1000)
    # Residual samples also count in CFR_DROP2, which may raise CFR_DROP with them
    source = Source(case, CFR_RESID + chain, companions=1 << (CFR_DROP + chain))
    first = case.now + 2
    case.tdata[first - ACT_INPUT - 30:first + 30, chain, :, 0] = 8000
    case.tvalid[first - ACT_INPUT - 30:first + 30, chain] = True
    case.write(reg(chain, CFR_CTRL), 0x02, at=first)
    last = case.write(reg(chain, CFR_CTRL), 0x00)
    source.check(last - ACT_INPUT - 1 + SAMPLE_VISIBLE)
    return source


def late_source(case, chain, big):
    """Tables that double the gain, swapped in by a commit whose point has passed."""
    entry = big * big >> 24
    for table in range(8):
        for index in (0, entry):
            case.write(TBL_ADDR, chain << 12 | table << 6 | index)
            gain = word((32767, 0) if table == 0 else (0, 0))
            if gain != case.tbl_gain:
                case.write(TBL_GAIN, gain)
                case.tbl_gain = gain
            case.write(TBL_SLOPE, 0)
    source = Source(case, LATE_COMMIT + chain)
    case.write(reg(chain, COMMIT_BEAT), 0)
    commit = case.write(reg(chain, COMMIT), 0)
    source.check(commit + LATE_VISIBLE)
    return source


def sat_source(case, chain, big):
    """One accepted beat that the doubled gain drives past full scale."""
    # Bypass goes by the beat at the actuator input, so the earlier traffic must be past it
    last = int(np.nonzero(case.tvalid[:, chain])[0].max())
    case.skip_to(last + ACT_INPUT + 2)
    case.write(reg(chain, ACT_CTRL), 0)
    source = Source(case, ACT_SAT + chain)
    beat = case.now + 4
    case.tdata[beat, chain, :, 0] = big
    case.tvalid[beat, chain] = True
    source.check(beat + SAMPLE_VISIBLE)
    return source


def irq_sources():
    """Each of the 16 datapath status bits raised by its own event."""
    case = Case(3700, 31)
    load_cfr_pulse(case)

    big = 20000
    sources = []
    for chain in range(CHAINS):
        sources.append(drop_source(case, chain))
        case.skip_to(case.now + 200)
        sources.append(resid_source(case, chain))
        sources.append(late_source(case, chain, big))
        sources.append(sat_source(case, chain, big))
    case.skip_to(case.now + 10)
    case.read(IRQ_STATUS, 0)
    require(case.now < case.cycles, f"interrupt case needs {case.now} cycles")

    def check(result):
        for source in sources:
            source.verify(result)
        require(sorted(s.bit for s in sources) == list(range(16)), "a source is missing")
    case.checks.append(check)
    return case.finish()


CASES = [
    ("dir_irq_sources", irq_sources),
]
