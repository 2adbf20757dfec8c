"""MEM_DATA reads set up around a short power-on reset and a short reset in mid-run."""
from cases_directed import Case
from cases_header import load_header
from cases_registers import finish_trimmed

H = load_header()

# Memories read only with the engine idle, with their words
IDLE_READ = {H.SBD_MEM_Z: H.SBD_MEM_CAPTURE_WORDS, H.SBD_MEM_Y: H.SBD_MEM_CAPTURE_WORDS,
             H.SBD_MEM_ACC: H.SBD_MEM_ACC_WORDS, H.SBD_MEM_PENDING: H.SBD_MEM_COEF_WORDS,
             H.SBD_MEM_SOLUTION: H.SBD_MEM_SOLUTION_WORDS}
# Access phase in the first, second and third cycle after reset, so the setup
# phase is in the last reset cycle, the first cycle after it or the second
ACCESSES = (0, 1, 2)
RESET_LENGTHS = (1, 2)
# Names per power-on case, each with its own random initial state
POWER_ON_NAMES = 3


def memory_read(case):
    """A MEM_DATA read of word 0 of memory 0 in the cycle the case stands at, judged by
    the rule for an idle engine, then MEM_ADDR, which only an accepted read steps."""
    access = case.now - case.epoch
    refused = access <= 1
    if refused:
        case.read(H.SBD_REG_MEM_DATA, 0, err=True)
    else:
        # Nothing has written the RAM since power-up, so only the answer is known
        case.read(H.SBD_REG_MEM_DATA, mask=0)
    case.read(H.SBD_REG_MEM_ADDR, 0 if refused else 1)


def place(case, access):
    if access == 0:
        case.first_after_reset()
    else:
        case.skip_to(case.epoch + access)


class PowerOn:
    """A case builder with its own power-on reset, which run.py hands to the bench."""

    def __init__(self, length, access):
        self.init_reset = length
        self.access = access
        self.__doc__ = (f"MEM_DATA read with its access phase in cycle {access} after a "
                        f"{length}-cycle power-on reset.")

    def __call__(self):
        case = Case(64, 61, init_reset=self.init_reset)
        place(case, self.access)
        memory_read(case)

        # A later read with the engine idle is taken and steps the address
        case.read(H.SBD_REG_MEM_DATA, mask=0)
        case.read(H.SBD_REG_MEM_ADDR, 1 if self.access <= 1 else 2)
        case.read_beat_count()
        return finish_trimmed(case)


def mid_run():
    """MEM_DATA reads around resets of 1 and 2 cycles, after a read of a far word of
    each idle-only memory."""
    case = Case(600, 62)
    index = 0
    for length in RESET_LENGTHS:
        for access in ACCESSES:
            for memory, words in IDLE_READ.items():
                # A one-cycle reset decodes a read set up in it with MEM_ADDR from before
                far = memory << H.SBD_MEM_ADDR_MEM_SHIFT | (words - 2 - index)
                index += 1
                case.write(H.SBD_REG_MEM_ADDR, far)
                case.read(H.SBD_REG_MEM_DATA, mask=0)
                case.read(H.SBD_REG_MEM_ADDR, far + 1)
                case.reset(case.now - 1, length)
                place(case, access)
                memory_read(case)
                case.read_beat_count()
                case.skip_to(case.now + 4)
    return finish_trimmed(case)


CASES = [(f"dir_mem_power_on{length}_cycle{access}_{name}", PowerOn(length, access))
         for length in RESET_LENGTHS for access in ACCESSES
         for name in range(1, POWER_ON_NAMES + 1)]
CASES.append(("dir_mem_mid_reset", mid_run))
