"""Commits and bypass clears refused while the shadow bank is not loaded."""
import numpy as np

from cases_datapath import LATE_BITS, actuator_reference, require_output
from cases_directed import (ACT_CTRL, ACT_STATUS, CHAINS, COMMIT, COMMIT_BEAT, IRQ_STATUS,
                            LANES, NAME_OFS, TBL_ADDR, TBL_GAIN, TBL_SLOPE, Case, commit,
                            load_tables, reg, smooth_tables, status_read, word)

TAPS = 0x76543210
RESET_LENGTH = 4
# A commit whose point lies this far ahead is still pending when bypass is cleared
PENDING_AHEAD = 300
# Bank status values: active bank, pending, bank 0 loaded, bank 1 loaded
BANK1 = 0b0001
PENDING = 0b0010
LOADED0 = 0b0100
LOADED1 = 0b1000


def first_entry(case, chain, tables):
    """Entry 0 of table 0 alone, which marks the shadow bank loaded."""
    gain, slope = (word(part) for part in tables[0, 0])
    case.write(TBL_ADDR, chain << 12)
    case.write(TBL_GAIN, gain)
    case.tbl_gain = gain
    return case.write(TBL_SLOPE, slope)


def shadow_refusals():
    """COMMIT and bypass clear refused on a shadow bank that is not loaded, then taken."""
    case = Case(4200, 41)
    case.noise(range(CHAINS), 0, case.cycles, 7000)
    first = [smooth_tables(case.rng) for _ in range(CHAINS)]
    second = [smooth_tables(case.rng, main=13000) for _ in range(CHAINS)]
    phases = [[(0, second[k])] for k in range(CHAINS)]
    bypass = [[] for _ in range(CHAINS)]

    def swap(chain, name, lane, tables):
        phases[chain].append((3 * (name - NAME_OFS) + lane, tables))

    def clear(chain, err=False, at=None):
        cycle = case.write(reg(chain, ACT_CTRL), 0, err=err, at=at)
        if not err:
            bypass[chain].append((cycle + 1, False))
        return cycle

    # Known tables in both banks, the first set in bank 1 and the second in bank 0
    for k in range(CHAINS):
        load_tables(case, k, first[k])
    points = [commit(case, k, 0, ahead=3)[1] for k in range(CHAINS)]
    case.skip_to(max(points) + 5)
    for k in range(CHAINS):
        load_tables(case, k, second[k])
        case.read(reg(k, ACT_STATUS), BANK1 | LOADED0 | LOADED1)

    # The reset keeps the RAM but marks both banks not loaded, with bank 0 active
    start = case.now + 2
    case.reset(start, RESET_LENGTH)
    case.tbl_gain = 0
    after = start + RESET_LENGTH + 1
    for k in range(CHAINS):
        case.read(reg(k, ACT_STATUS), 0)
        case.read(reg(k, ACT_CTRL), 0x1)

    # Chains 0 to 2 run on bank 1 again, with bank 0 left as the reset marked it
    for k in range(3):
        load_tables(case, k, first[k])
    for k in range(3):
        _, n = commit(case, k, 0, ahead=3)
        swap(k, n, 0, first[k])
    case.skip_to(n + 5)
    for k in range(3):
        case.read(reg(k, ACT_STATUS), BANK1 | LOADED1)

    # Chain 0: with bypass clear, a COMMIT is refused until one entry loads bank 0.
    # The refused one names a past point, so taking it would also raise LATE_COMMIT.
    clear(0)
    case.write(reg(0, COMMIT_BEAT), 5)
    C = case.write(reg(0, COMMIT), 0, err=True)
    case.read(reg(0, ACT_STATUS), BANK1 | LOADED1, at=C + 2)
    case.read(reg(0, COMMIT_BEAT), 5)
    first_entry(case, 0, second[0])
    case.read(reg(0, ACT_STATUS), BANK1 | LOADED0 | LOADED1)
    C, n = commit(case, 0, 1, ahead=20)
    swap(0, n, 1, second[0])
    for at in (n + 1, n + 3, n + 5):
        status_read(case, 0, at, C, n, 1, LOADED0 | LOADED1)

    # Chain 1: a COMMIT to bank 0 is taken in bypass, and clearing bypass is then
    # refused until the swap. After it the active bank is not loaded, so still refused.
    C1, n1 = commit(case, 1, 2, ahead=PENDING_AHEAD)
    swap(1, n1, 2, second[1])
    case.read(reg(1, ACT_STATUS), BANK1 | PENDING | LOADED1)
    clear(1, err=True)
    case.read(reg(1, ACT_CTRL), 0x1)
    case.read(reg(1, ACT_STATUS), BANK1 | PENDING | LOADED1)

    # Chain 2: the same with one entry loaded into bank 0 first, so the clear is taken
    first_entry(case, 2, second[2])
    case.read(reg(2, ACT_STATUS), BANK1 | LOADED0 | LOADED1)
    C2, n2 = commit(case, 2, 1, ahead=PENDING_AHEAD)
    swap(2, n2, 1, second[2])
    case.read(reg(2, ACT_STATUS), BANK1 | PENDING | LOADED0 | LOADED1)
    clear(2)
    case.read(reg(2, ACT_CTRL), 0)
    case.read(reg(2, ACT_STATUS), BANK1 | PENDING | LOADED0 | LOADED1)

    # Chain 3: in bypass a COMMIT to a bank that is not loaded is taken and does no
    # harm, because bypass cannot be cleared until a loaded bank is active again
    C3, n3 = commit(case, 3, 0, ahead=4)
    swap(3, n3, 0, first[3])
    case.skip_to(n3 + 5)
    case.read(reg(3, ACT_STATUS), BANK1)
    clear(3, err=True)
    first_entry(case, 3, second[3])
    case.read(reg(3, ACT_STATUS), BANK1 | LOADED0)
    _, n = commit(case, 3, 2, ahead=4)
    swap(3, n, 2, second[3])
    case.skip_to(n + 5)
    case.read(reg(3, ACT_STATUS), LOADED0)
    clear(3)

    # Now bank 1 of chain 3 is the shadow bank, not loaded since the reset
    case.write(reg(3, COMMIT_BEAT), 7)
    C = case.write(reg(3, COMMIT), 1, err=True)
    case.read(reg(3, ACT_STATUS), LOADED0, at=C + 2)
    first_entry(case, 3, first[3])
    case.read(reg(3, ACT_STATUS), LOADED0 | LOADED1)
    C, n = commit(case, 3, 1, ahead=12)
    swap(3, n, 1, first[3])
    for at in (n + 1, n + 3, n + 5):
        status_read(case, 3, at, C, n, 0, LOADED0 | LOADED1)

    # Chain 1 after its swap, and chain 2 after its swap with bypass clear
    case.skip_to(max(n1, n2) + 5)
    case.read(reg(1, ACT_STATUS), LOADED1)
    clear(1, err=True)
    case.read(reg(1, ACT_CTRL), 0x1)
    case.read(reg(2, ACT_STATUS), LOADED0 | LOADED1)

    case.skip_to(case.cycles - 20)
    for k, value in enumerate((LOADED0 | LOADED1, LOADED1, LOADED0 | LOADED1,
                               BANK1 | LOADED0 | LOADED1)):
        case.read(reg(k, ACT_STATUS), value)
    case.read(IRQ_STATUS, 0, mask=LATE_BITS)

    def check(result):
        for k in range(CHAINS):
            z = actuator_reference(case, k, TAPS, phases[k], bypass[k])
            require_output(result, case, k, z, first_beat=after)
    case.checks.append(check)
    return case.finish()


CASES = [
    ("dir_shadow_refusals", shadow_refusals),
]
