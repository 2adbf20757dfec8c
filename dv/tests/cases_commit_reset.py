"""Random software commits cut by resets of one to four cycles, on every chain in traffic."""
import numpy as np

from cases_datapath import LATE_BITS
from cases_directed import (ACT_CTRL, ACT_STATUS, CHAINS, COMMIT, COMMIT_BEAT, DP_LAT,
                            IRQ_ENABLE, IRQ_STATUS, LANES, MAX32, NAME_OFS, TBL_ADDR, TBL_GAIN,
                            TBL_SLOPE, Case, reg, require, spec_actuator, word)
from cases_registers import finish_trimmed

TAPS = 0x76543210
TABLES = 8
LATE_SHIFT = 12
HALF = 1 << 31

# Every sample power stays below 2^24, so the actuator reads entry 0 of each table alone
RADIUS = 4000

# Where the reset falls for each kind of point. Past, current and exact points are all
# taken in the beat after the write, so there the point is the cycle after the access.
PLACES = {
    "past": (None, "access", "swap", "later"),
    "current": (None, "access", "swap", "later"),
    "exact": (None, "access", "swap", "later"),
    "near": (None, "access", "before", "point", "swap", "later"),
    "far": (None, "access", "before", "point", "swap", "later"),
}
LATE_KINDS = ("past", "current")

# A swapped beat is on the DAC 11 cycles after the point, so a reset this many
# cycles after the swap or later lets the first swapped beats out
SEEN_AFTER_SWAP = 12


def new_tables(rng):
    """Entry 0 of every table: table 0 near unity, small memory terms, small slopes."""
    tables = np.zeros((TABLES, 1, 2, 2), np.int64)
    tables[0, 0, 0] = rng.integers(13000, 19000), rng.integers(-3000, 3000)
    tables[1:, 0, 0] = rng.integers(-1500, 1500, (TABLES - 1, 2))
    tables[:, 0, 1] = rng.integers(-300, 300, (TABLES, 2))
    return tables


class Chain:
    """Bank state of one chain as the interface specification gives it."""

    def __init__(self):
        self.active = 0
        self.loaded = [False, False]
        self.whole = [False, False]
        self.tables = [None, None]
        self.bypass = True
        self.pending = None
        self.phases = [(-LANES * NAME_OFS, None)]
        self.bypass_log = []

    def shadow(self):
        return 1 - self.active

    def swap(self):
        _, n, lane, _ = self.pending
        self.active ^= 1
        self.phases.append((LANES * (n - NAME_OFS) + lane, self.tables[self.active]))
        self.pending = None

    def settle(self, cycle):
        if self.pending and cycle >= self.pending[1] + 4:
            self.swap()

    def reset(self, cycle):
        # A swap in a beat before the reset has happened, a later point is dropped
        if self.pending and self.pending[1] < cycle:
            self.swap()
        self.pending = None
        self.active = 0
        self.loaded = [False, False]
        self.whole = [False, False]
        self.bypass = True
        self.phases.append((LANES * (cycle - NAME_OFS), self.tables[0]))
        self.bypass_log.append((cycle, True))

    def status(self, setup):
        self.settle(setup)
        active, pending = self.active, False
        if self.pending:
            start, n, _, _ = self.pending
            active ^= setup >= n + 1
            pending = start + 1 <= setup <= n + 3
        return active | pending << 1 | self.loaded[0] << 2 | self.loaded[1] << 3


class CommitResets:
    """Commits with points in the past, at the write, exact, near and far, and resets around them."""

    def __init__(self, cycles, seed):
        self.case = Case(cycles, seed)
        self.rng = self.case.rng
        self.chains = [Chain() for _ in range(CHAINS)]
        self.late = []
        self.clears = []

        case = self.case
        case.noise(range(CHAINS), 0, cycles, RADIUS)
        for chain in range(CHAINS):
            for _ in range(cycles // 1500):
                start = int(self.rng.integers(1, cycles - 100))
                case.gap(chain, start, start + int(self.rng.integers(4, 80)))
        power = (case.tdata ** 2).sum(axis=-1)
        require(power.max() < 1 << 24, "noise reaches table entry 1")

    # Reads judged on the tracked state

    def irq_status(self, setup):
        value = 0
        for chain in range(CHAINS):
            bit = 1 << (LATE_SHIFT + chain)
            events = [event for event, k in self.late if k == chain and event + 1 <= setup]
            clears = [write for write, mask in self.clears if mask & bit and write + 1 <= setup]
            # An event in the cycle of the clearing write leaves the bit set
            if events and (not clears or max(events) >= max(clears)):
                value |= bit
        return value

    def read_status(self, chain, want=None):
        at = max(want or 0, self.case.now)
        return self.case.read(reg(chain, ACT_STATUS), self.chains[chain].status(at - 1), at=at)

    def read_irq(self, want=None):
        at = max(want or 0, self.case.now)
        return self.case.read(IRQ_STATUS, self.irq_status(at - 1), at=at)

    # Register sequences

    def wait_free(self, chain):
        state = self.chains[chain]
        if state.pending:
            self.case.skip_to(state.pending[1] + 4)
            state.settle(self.case.now)

    def load(self, chain):
        """New tables into the shadow bank, all eight after a reset and some of them later."""
        case, rng, state = self.case, self.rng, self.chains[chain]
        bank = state.shadow()
        fresh = new_tables(rng)
        if state.whole[bank]:
            tables = state.tables[bank].copy()
            picked = np.sort(rng.choice(TABLES, int(rng.integers(1, TABLES + 1)), replace=False))
            tables[picked] = fresh[picked]
        else:
            tables, picked = fresh, range(TABLES)
        for table in picked:
            case.write(TBL_ADDR, chain << 12 | table << 6)
            gain = word(tables[table, 0, 0])
            if gain != case.tbl_gain:
                case.write(TBL_GAIN, gain)
                case.tbl_gain = gain
            case.write(TBL_SLOPE, word(tables[table, 0, 1]))
        state.tables[bank] = tables
        state.loaded[bank] = True
        state.whole[bank] = True

    def commit(self, chain, lane, beat):
        """COMMIT_BEAT and COMMIT, with the point and lateness from the Commit rules."""
        case, state = self.case, self.chains[chain]
        C = case.now + 2
        state.settle(C)
        taken = state.pending is None and (state.bypass or state.loaded[state.shadow()])
        case.write(reg(chain, COMMIT_BEAT), beat & MAX32)
        require(case.write(reg(chain, COMMIT), lane, err=not taken) == C, "COMMIT placed late")
        if not taken:
            return C, None
        ahead = (beat - (C + 1 - case.epoch)) & MAX32
        late = ahead >= HALF
        n, lane = (C + 1, 0) if late else (C + 1 + ahead, lane)
        state.pending = (C, n, lane, late)
        if late:
            self.late.append((C + 2, chain))
        return C, n

    def ready(self, chain):
        """Bypass cleared on a loaded bank, and new tables in the shadow bank."""
        case, rng, state = self.case, self.rng, self.chains[chain]
        self.wait_free(chain)
        if state.bypass:
            if not state.loaded[state.active]:
                self.load(chain)
                self.commit(chain, int(rng.integers(0, LANES)),
                            case.now + 2 - case.epoch + int(rng.integers(1, 6)))
                self.wait_free(chain)
            cycle = case.write(reg(chain, ACT_CTRL), 0)
            state.bypass = False
            state.bypass_log.append((cycle + 1, False))
        self.load(chain)

    def reset(self, cycle, length, chain):
        case = self.case
        case.reset(cycle, length)
        for state in self.chains:
            state.reset(cycle)
        self.late.clear()
        self.clears.clear()
        case.tbl_gain = 0

        # Reset values on every chain
        for k in range(CHAINS):
            self.read_status(k)
        case.read(reg(chain, ACT_CTRL), 0x1)
        case.read(reg(chain, COMMIT_BEAT), 0)
        self.read_irq()
        case.read_beat_count()
        case.write(IRQ_ENABLE, LATE_BITS)

    # One trial

    def point(self, kind, base):
        """Beat of the point for a COMMIT whose first possible beat is base."""
        rng = self.rng
        if kind == "past":
            choice = rng.integers(0, 3)
            if choice == 2:
                return base + HALF + int(rng.integers(0, 5000))
            return base - (2, int(rng.integers(3, 5000)))[choice]
        if kind == "current":
            return base - 1
        if kind == "exact":
            return base
        if kind == "near":
            return base + int(rng.integers(1, 5))
        return base + int(rng.integers(20, 300))

    def bystanders(self, chain):
        """Other chains: some leave bypass, some get a commit pending across the trial."""
        rng = self.rng
        for other in range(CHAINS):
            if other == chain:
                continue
            state = self.chains[other]
            if state.bypass and rng.random() < 0.25:
                self.ready(other)
            state.settle(self.case.now + 2)
            if state.pending is None and rng.random() < 0.4:
                self.commit(other, int(rng.integers(0, LANES)),
                            self.case.now + 3 - self.case.epoch + int(rng.integers(2, 200)))

    def trial(self, chain, kind, place):
        case, rng = self.case, self.rng
        self.ready(chain)
        self.bystanders(chain)
        self.read_status(chain)

        lane = int(rng.integers(0, LANES))
        C = case.now + 2
        C, n = self.commit(chain, lane, self.point(kind, C + 1 - case.epoch))
        require(n is not None, f"COMMIT of chain {chain} at {C} refused")
        cycle = {None: None, "access": C + 1, "before": n - 1, "point": n, "swap": n + 1,
                 "later": n + SEEN_AFTER_SWAP + int(rng.integers(0, 24))}[place]
        last = cycle - 1 if cycle is not None else None

        def fits(at):
            return last is None or max(at, case.now) <= last

        # Pending and still on the old bank
        if fits(C + 2):
            self.read_status(chain, C + 2)

        # While a far point waits: table write and COMMIT refused, new COMMIT_BEAT kept
        if kind == "far" and fits(case.now + 10) and case.now + 10 < n:
            table = int(rng.integers(0, TABLES))
            case.write(TBL_ADDR, chain << 12 | table << 6 | 5)
            case.write(TBL_SLOPE, 0x00400040, err=True)
            case.read(TBL_ADDR, chain << 12 | table << 6 | 5)
            case.write(reg(chain, COMMIT), lane, err=True)
            case.write(reg(chain, COMMIT_BEAT), int(rng.integers(0, MAX32)))

        # LATE_COMMIT raised, then cleared
        if kind in LATE_KINDS and fits(C + 4):
            self.read_irq(C + 4)
            bit = 1 << (LATE_SHIFT + chain)
            if fits(case.now):
                self.clears.append((case.write(IRQ_STATUS, bit), bit))
            if fits(case.now):
                self.read_irq()

        # Around the swap: old bank, new bank with pending set, pending clear
        for want in (n, n + 2, n + 5):
            if fits(want):
                self.read_status(chain, want)

        if cycle is not None:
            self.reset(cycle, int(rng.integers(1, 5)), chain)
        case.skip_to(case.now + int(rng.integers(0, 30)))

    # Output from the bank history

    def accepted(self, chain):
        case = self.case
        accepted = case.tvalid[:, chain].copy()
        accepted[0] = False
        for command in case.cmds:
            if command[0] == "RST":
                accepted[command[1]:command[1] + command[2] + 1] = False
        return accepted

    def reference(self, chain):
        """Spec output of every beat from the swaps, resets and bypass clears of the chain."""
        state = self.chains[chain]
        x = self.case.stream(chain)
        samples = len(x)
        names = np.arange(samples) // LANES + NAME_OFS
        bypassed = np.ones(samples, bool)
        for name, flag in state.bypass_log:
            bypassed[names >= name] = flag
        z = x.copy()
        phases = sorted(state.phases, key=lambda phase: phase[0])
        ends = [start for start, _ in phases[1:]] + [samples]
        for (start, tables), end in zip(phases, ends):
            start, end = max(start, 0), min(max(end, 0), samples)
            live = np.nonzero(~bypassed[start:end])[0]
            if not len(live):
                continue
            require(tables is not None, f"chain {chain} leaves bypass on unknown tables")
            first = start + int(live[0])
            history = max(first - LANES, 0)
            out, _ = spec_actuator(x[history:end], TAPS, 0, tables[:, :, 0], tables[:, :, 1])
            z[first:end] = np.where(bypassed[first:end, None], x[first:end],
                                    out[first - history:])
        return z.reshape(-1, LANES, 2)

    def output_check(self, result):
        case = self.case
        beats = np.arange(case.cycles - DP_LAT)
        # Beats still in the datapath when a reset comes are lost
        lost = np.zeros(len(beats), bool)
        for command in case.cmds:
            if command[0] == "RST":
                lost |= (beats < command[1]) & (beats + DP_LAT >= command[1])
        for chain in range(CHAINS):
            alive = self.accepted(chain)[:len(beats)] & ~lost
            want = np.where(alive[:, None, None], self.reference(chain)[:len(beats)], 0)
            data = result["dac_data"][DP_LAT:, chain]
            valid = result["dac_valid"][DP_LAT:, chain]
            bad = np.nonzero((data != want).any(axis=(1, 2)) | (valid != alive))[0]
            require(len(bad) == 0, f"chain {chain} model output differs from the bank history "
                    f"at beat {bad[0] if len(bad) else 0}")
            require(not result["dac_valid"][:DP_LAT, chain].any(), "output before the first beat")

    def run(self):
        case, rng = self.case, self.rng
        case.write(IRQ_ENABLE, LATE_BITS)
        trials = [(chain, kind, place) for chain in range(CHAINS)
                  for kind, places in PLACES.items() for place in places]
        for index in rng.permutation(len(trials)):
            self.trial(*trials[index])

        # Drain, then the final state of every chain
        case.skip_to(case.now + DP_LAT + 20)
        for chain in range(CHAINS):
            self.read_status(chain)
        self.read_irq()
        case.checks.append(self.output_check)
        return finish_trimmed(case)


def commit_reset_random_71():
    """Commits past, current, exact, near and far on every chain, resets around them."""
    return CommitResets(40000, 71).run()


def commit_reset_random_72():
    """The same with seed 72."""
    return CommitResets(40000, 72).run()


def commit_reset_random_73():
    """The same with seed 73."""
    return CommitResets(40000, 73).run()


CASES = [
    ("reset_commit_random_71", commit_reset_random_71),
    ("reset_commit_random_72", commit_reset_random_72),
    ("reset_commit_random_73", commit_reset_random_73),
]
