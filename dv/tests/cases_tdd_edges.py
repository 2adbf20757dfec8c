"""TDD transmit-off edges swept across CFR pulses in flight, for each stage alone and both."""
import numpy as np

from cases_directed import (CFR_DROP1, CFR_DROP2, CFR_RESID, CHAINS, IRQ_STATUS, LANES, Case,
                            cfr_pulse, cfr_setup, load_pulse, reg)

SPACING = 64
OFFSETS = range(-24, 25)
LENGTHS = (1, 3, 8)
THR1, THR2 = 14000, 12000

# CFR_CTRL and stage 1 gain per chain: stage 1 alone, stage 2 alone, both, and
# both with a weak stage 1 so that stage 2 has more left to cancel
SETTINGS = [(0x01, None), (0x02, None), (0x03, None), (0x23, 18000)]


def tdd_pulse_edges():
    """Gap edges at every beat offset from 24 before to 24 after a peak."""
    peaks = len(OFFSETS)
    case = Case(1400 + SPACING * peaks + 300, 11)
    pulse = cfr_pulse()
    for k in range(CHAINS):
        load_pulse(case, k, pulse)
    for k, (ctrl, gain1) in enumerate(SETTINGS):
        cfr_setup(case, k, ctrl, THR1, THR2, gain1)
        if ctrl & 0x2:
            case.bounds.append((k, THR2))

    start = case.now + 4
    stop = start + SPACING * peaks + 100
    case.noise(range(CHAINS), start, stop, 2000)

    # One isolated peak per offset, the gap length and lane turning over with it
    for index, offset in enumerate(OFFSETS):
        beat = start + 60 + SPACING * index
        length = LENGTHS[index % len(LENGTHS)]
        for k in range(CHAINS):
            lane = (index + k) % LANES
            amplitude = case.rng.uniform(19000, 26000)
            angle = case.rng.uniform(0, 2 * np.pi)
            case.put(k, 3 * beat + lane, (round(amplitude * np.cos(angle)),
                                          round(amplitude * np.sin(angle))))
            first = beat + offset + (k % 2)
            case.gap(k, first, first + length)

    def every_peak_allocated(result):
        # A peak inside its own gap is gone, every other one gets a pulse of each enabled stage
        for k, (ctrl, _) in enumerate(SETTINGS):
            kept = sum(1 for index, offset in enumerate(OFFSETS)
                       if not offset + (k % 2) <= 0 < offset + (k % 2) + LENGTHS[index % 3])
            allocs = result["state"]["chains"][k]["allocs"]
            if ctrl & 0x1 and allocs[0] < kept:
                raise AssertionError(f"chain {k}: stage 1 allocated {allocs[0]} of {kept} peaks")
            if ctrl == 0x02 and allocs[1] < kept:
                raise AssertionError(f"chain {k}: stage 2 allocated {allocs[1]} of {kept} peaks")
    case.checks.append(every_peak_allocated)

    case.skip_to(case.cycles - 40)
    for k in range(CHAINS):
        for offset in (CFR_DROP1, CFR_DROP2, CFR_RESID):
            case.read(reg(k, offset))
    case.read(IRQ_STATUS)
    return case.finish()


CASES = [
    ("dir_tdd_pulse_edges", tdd_pulse_edges),
]
