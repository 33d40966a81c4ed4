import numpy as np

from . import geometry as geo
from . import regs
from . import traffic
from .case import Case
from .chip import ModelError
from .gen_readout import ACCEPT, ReadoutCase, full_core, readout_value
from .readout import Ready

SPARSE_TESTS = {}

DENSE, SPARSE, EMPTY = "dense", "sparse", "empty"

# The model takes every accept as kept with a sink that is always ready, so the accepts are
# placed for a sink that takes one beat in two cycles and starts an event 64 cycles after its
# accept, with this many crossings of the derandomizer left free.
DRAIN_CYCLES = 2
COPY_CYCLES = 64
SPARE_CROSSINGS = 8


def test(function):
    SPARSE_TESTS[function.__name__] = function
    return function


def core_position(tower):
    return geo.HALO + tower // geo.CORE, geo.HALO + tower % geo.CORE


def block_of(row, column):
    return (row - geo.HALO) // 4, (column - geo.HALO) // 4


def nonzero_code(rng):
    """A raw code with EM only, HAD only or both, so that neither byte alone marks a tower."""
    em, had = int(rng.integers(1, 256)), int(rng.integers(1, 256))
    return traffic.tower(*((em, 0), (0, had), (em, had))[int(rng.integers(3))])


def dense(rng):
    from . import gen
    return full_core(rng, gen.moderate(rng))


def sparse_grid(rng, avoid=None):
    """A few nonzero core towers on rows, columns and 4 by 4 blocks that `avoid` does not hold,
    sometimes a halo tower beside them. Returns the grid and the rows, columns and blocks used."""
    used = {"rows": set(), "columns": set(), "blocks": set()}
    avoid = avoid or used
    raw = traffic.empty()
    wanted = int(rng.integers(1, 5)) if geo.CORE > 2 else 1
    for tower in rng.permutation(geo.CORE * geo.CORE):
        if len(used["rows"]) == wanted:
            break
        row, column = core_position(int(tower))
        block = block_of(row, column)
        taken = [(row, "rows"), (column, "columns"), (block, "blocks")]
        if geo.CORE > 2 and any(key in avoid[name] or key in used[name] for key, name in taken):
            continue
        if geo.CORE <= 2 and row in avoid["rows"] and column in avoid["columns"]:
            continue
        raw[row, column] = nonzero_code(rng)
        for key, name in taken:
            used[name].add(key)
    if rng.random() < 0.3:
        raw[int(rng.integers(0, geo.HALO)), int(rng.integers(0, geo.COLS))] = nonzero_code(rng)
    return raw, used


def record_beats(raw):
    core = raw[geo.HALO:geo.HALO + geo.CORE, geo.HALO:geo.HALO + geo.CORE]
    return 7 + -(-int(np.count_nonzero(core)) // 4)


def check_margin(case):
    """The accepts of the model against the slow sink of the placement."""
    capacity = 4 * geo.DERAND_EVENTS
    held = []
    sink = 0
    for event in case.readout.events:
        if event.dropped or event.error:
            raise ModelError(f"{case.name}: accept {event.number} is dropped or in error")
        occupancy = sum(size for end, size in held if end > event.cycle)
        if occupancy + event.window > capacity:
            raise ModelError(f"{case.name}: the accept at cycle {event.cycle} would not fit "
                             f"beside {occupancy} crossings with a slow sink")
        start = max(sink, event.cycle + COPY_CYCLES)
        sink = start + DRAIN_CYCLES * len(event.beats)
        held.append((sink, event.window))


class StaleRun:
    """Crossings from a crossing-zero, each against the crossing one pipeline depth earlier on
    its row, with W stepped by commits and accepts placed for the slow sink."""

    def __init__(self, case, latency, windows, count):
        self.case = case
        self.latency = latency
        self.count = count
        depth = geo.PIPE_DEPTH
        rng = case.rng

        # dense, sparse or empty, the kind chosen by the kind one depth earlier, and a sparse
        # crossing on other rows, columns and blocks than a sparse one there
        self.kinds, self.grids, self.used, self.prior = [], [], [], []
        for number in range(count):
            prior, avoid = (self.kinds[number - depth], self.used[number - depth]) \
                if number >= depth else (None, None)
            if prior is None:
                kind = str(rng.choice([DENSE, SPARSE, EMPTY], p=[0.6, 0.25, 0.15]))
            elif prior == DENSE:
                kind = SPARSE if rng.random() < 0.65 else EMPTY
            else:
                kind = DENSE if rng.random() < 0.5 else SPARSE
            raw, places = sparse_grid(rng, avoid) if kind == SPARSE else (None, None)
            if kind == DENSE:
                raw = dense(rng)
            elif kind == EMPTY:
                raw = traffic.empty()
            self.kinds.append(kind)
            self.grids.append(raw)
            self.used.append(places)
            self.prior.append(prior)

        # W steps every 48 slots, in force from the slot after the resync
        self.commits = {block: windows[(index + 1) % len(windows)]
                        for index, block in enumerate(range(40, count - 8, 48))
                        if len(windows) > 1}
        window_at, window, pending = [], windows[0], {}
        for number in range(count):
            window_at.append(window)
            if number in self.commits:
                pending[number + 2] = self.commits[number]
            window = pending.pop(number, window)

        # accepts at least three slots apart, on windows that read a crossing whose row held
        # another kind before or that is sparse, and on the others every 20 slots
        def interesting(slot):
            return self.prior[slot] is not None and (self.kinds[slot] != self.prior[slot]
                                                      or self.kinds[slot] == SPARSE)

        self.accepts, held, sink, last = {}, [], 0, -3
        for number in range(latency, count - 1):
            size = window_at[number]
            slots = range(number - latency, number - latency + size)
            if number - last < 3 or not (any(map(interesting, slots)) or number - last >= 20):
                continue
            cycle = 9 * number
            occupancy = sum(crossings for end, crossings in held if end > cycle)
            if occupancy + size > 4 * geo.DERAND_EVENTS - SPARE_CROSSINGS:
                continue
            beats = 1 + sum(record_beats(self.grids[slot]) for slot in slots)
            sink = max(sink, cycle + COPY_CYCLES) + DRAIN_CYCLES * beats
            held.append((sink, size))
            self.accepts[number] = size
            last = number

        # a CRC error on the link of one tower of some sparse crossings after dense ones, whose
        # towers must then be stored as 0
        self.errors = {}
        for number in range(count):
            if self.kinds[number] == SPARSE and self.prior[number] == DENSE \
                    and rng.random() < 0.25:
                core = self.grids[number][geo.HALO:geo.HALO + geo.CORE,
                                          geo.HALO:geo.HALO + geo.CORE]
                row, column = np.argwhere(core)[0] + geo.HALO
                self.errors[number] = int(geo.TOWER_LINK[row, column])

    def emit(self):
        """Every crossing but the last, which the caller sends with the restart."""
        case = self.case
        for number, raw in enumerate(self.grids[:-1]):
            fc = (1 if number == 0 else 0) | (ACCEPT if number in self.accepts else 0)
            fc |= 2 if number - 2 in self.commits else 0
            slot = case.slot(raw, fc=fc, comment=self.kinds[number])
            if number in self.errors:
                case.frame(slot, self.errors[number]).crcxor = 0x1021
            if number in self.commits:
                case.commit_window(slot, self.latency, self.commits[number])

    def note(self, name):
        read = [slot for number, size in self.accepts.items()
                for slot in range(number - self.latency, number - self.latency + size)]
        pairs = {}
        for slot in read:
            if self.prior[slot] is not None:
                pair = f"{self.kinds[slot]} after {self.prior[slot]}"
                pairs[pair] = pairs.get(pair, 0) + 1
        return (f"{name}: {self.count} crossings, {len(self.accepts)} accepts reading "
                f"{len(read)} crossings, against the crossing last written on the row: "
                + ", ".join(f"{pairs[pair]} {pair}" for pair in sorted(pairs))
                + f", {sum(1 for slot in read if slot in self.errors)} with a CRC error")


@test
def readout_stale():
    from . import gen

    full = geo.CURRENT is geo.FULL
    latency = 8 if full else 4
    windows = (1, 2, 3) if full else (1,)
    count = 2 * geo.PIPE_DEPTH + 96 if full else 240
    case = ReadoutCase("readout_stale", 112, Ready("always", 0, 0))
    settings = gen.menu_settings(case.rng)
    settings[regs.READOUT] = readout_value(latency, windows[0])
    case.start(settings)
    case.skew = case.rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    run = StaleRun(case, latency, windows, count)
    run.emit()
    case.notes.append(f"L {latency}, W {' '.join(map(str, windows))}")
    case.notes.append(run.note("readout_stale"))
    case.close(run.grids[-1], accepts=list(run.accepts.values()))
    case.run()
    check_margin(case)
    return case


def single(row, column, code):
    raw = traffic.empty()
    raw[row, column] = code
    return raw


def on_link(rng, link):
    """Nonzero towers on the payload words of one link and nowhere else."""
    raw = traffic.empty()
    for word in range(1, geo.PAYLOAD_WORDS + 1):
        column = geo.link_column(link, word)
        if column < geo.COLS:
            for row in geo.link_rows(link):
                raw[row, column] = nonzero_code(rng)
    return raw


def lone_jet(rng):
    """A hadronic super-tower at a jet position, above the seed and never an e/γ candidate."""
    low, high = geo.HALO // 2, (geo.ROWS - geo.HALO) // 2
    i, j = int(rng.integers(low, high)), int(rng.integers(low, high))
    raw = traffic.empty()
    for row in (2 * i, 2 * i + 1):
        for column in (2 * j, 2 * j + 1):
            raw[row, column] = traffic.tower(0, traffic.code(float(rng.uniform(30, 90))))
    return raw


@test
def sparse():
    from . import gen

    case = Case("sparse", 113)
    rng = case.rng
    case.start(gen.menu_settings(rng))
    case.skew = gen.spread_skews(rng)
    intents = {}

    def crossing(raw, fc=0, comment="", eg=None, jets=None):
        slot = case.slot(raw, fc=fc, comment=comment)
        if eg is not None:
            intents[len(case.stim.blocks()) - 1] = (eg, jets, comment)
        return slot

    def empties(count, comment="empty"):
        for _ in range(count):
            crossing(traffic.empty(), comment=comment)

    codes = [0x0001, 0x0100, traffic.tower(traffic.code(30)), traffic.tower(traffic.code(120), 3),
             traffic.tower(0, traffic.code(200)), 0x00FF, 0xFF00]
    crossing(dense(rng), fc=1, comment="crossing-zero, dense")

    # one tower in every column and both halves of every payload word, after a dense crossing,
    # and no tower at all every fourth time
    for number, (column, parity) in enumerate((column, parity) for column in range(geo.COLS)
                                              for parity in (0, 1)):
        row = 2 * int(rng.integers(0, geo.ROWS // 2)) + parity
        crossing(dense(rng), comment="dense")
        crossing(single(row, column, codes[number % len(codes)]),
                 comment=f"one tower at row {row} column {column}")
        if number % 4 == 3:
            crossing(dense(rng), comment="dense")
            crossing(traffic.empty(), comment="empty")

    # core edge and the halo rows and columns beside it
    edges = (geo.HALO - 1, geo.HALO, geo.ROWS - geo.HALO - 1, geo.ROWS - geo.HALO)
    for number, (first, second) in enumerate((first, second) for first in edges
                                             for second in edges):
        crossing(dense(rng), comment="dense")
        crossing(single(first, second, codes[number % len(codes)]),
                 comment=f"one tower at row {first} column {second}")

    # runs of empty crossings, a saturated layer after each
    middle = geo.HALO + geo.CORE // 2
    for run, (row, column, code) in ((3, (middle, middle, 0x00FF)),
                                     (8, (geo.HALO, geo.COLS - geo.HALO - 1, 0xFF00)),
                                     (20, (middle - 1, geo.HALO, 0xFFFF)),
                                     (5, (0, middle, 0x00FF))):
        crossing(dense(rng), comment="dense")
        empties(run)
        crossing(single(row, column, code), comment=f"saturated {code:04x} at row {row} "
                 f"column {column}")
        empties(2)

    # one e/γ candidate alone and one jet alone, after empty and after dense crossings, the
    # candidate of class 2, below the jet seed and inside the planes of both builds
    for before in ("empty", "dense"):
        for _ in range(3):
            crossing(traffic.empty() if before == "empty" else dense(rng), comment=before)
            row = int(rng.integers(geo.HALO, geo.ROWS - geo.HALO))
            column = int(rng.integers(geo.HALO, geo.COLS - geo.HALO))
            code = traffic.tower(traffic.code(float(rng.uniform(17, 27))))
            crossing(single(row, column, code), comment=f"one e/γ candidate after {before}",
                     eg=1, jets=0)
            crossing(traffic.empty() if before == "empty" else dense(rng), comment=before)
            crossing(lone_jet(rng), comment=f"one jet after {before}", eg=0, jets=1)
    empties(2)

    # a link mask committed between a dense and an empty crossing, the masked link carrying
    # towers on otherwise empty crossings
    masked = geo.LINKS_PER_COLUMN // 2
    bad = masked + 1
    slot = crossing(dense(rng), comment="dense")
    case.apb_write(slot, 1, regs.link_mask(0), 1 << masked, err=0)
    case.apb_write(slot, 3, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
    crossing(dense(rng), comment="dense")
    crossing(dense(rng), fc=2, comment="dense, resync commits the link mask")
    for _ in range(3):
        crossing(on_link(rng, masked), comment=f"towers on masked link {masked} only")
    empties(2)

    # a bad link on otherwise empty crossings: CRC error, crossing mismatch, then down
    slot = crossing(traffic.empty(), comment=f"CRC error on link {bad}")
    case.frame(slot, bad).crcxor = 0x1021
    empties(1)
    slot = crossing(traffic.empty(), comment=f"crossing mismatch on link {bad}")
    case.frame(slot, bad).bcid ^= 4
    empties(1)
    slot = crossing(traffic.empty(), comment=f"link {bad} breaks")
    case.frame(slot, bad).gaps = (3,)
    for _ in range(3):
        slot = crossing(traffic.empty(), comment=f"link {bad} down")
    crossing(traffic.empty(), fc=1, comment="crossing-zero, link realigns")
    empties(2)

    # the mask cleared and thresholds changed by a commit between an empty and a dense crossing,
    # then the masked link down until the next crossing-zero
    slot = crossing(traffic.empty(), comment="empty")
    case.apb_write(slot, 1, regs.link_mask(0), 0, err=0)
    case.apb_write(slot, 3, regs.JET_SEED, 25, err=0)
    case.apb_write(slot, 5, regs.SUM_THRESHOLD, 0, err=0)
    case.apb_write(slot, 7, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
    empties(1)
    crossing(traffic.empty(), fc=2, comment="empty, resync commits")
    crossing(dense(rng), comment="dense")
    empties(3)
    crossing(dense(rng), fc=1, comment="crossing-zero, dense, link realigns")
    crossing(single(middle, middle, 0x0001), comment="one small tower")

    # a commit between a dense and an empty crossing, the menu back
    slot = crossing(dense(rng), comment="dense")
    case.apb_write(slot, 1, regs.JET_SEED, 40, err=0)
    case.apb_write(slot, 3, regs.SUM_THRESHOLD, 3, err=0)
    case.apb_write(slot, 5, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
    for _ in range(8):
        crossing(dense(rng), comment="dense")
    crossing(dense(rng), fc=2, comment="dense, resync commits")
    empties(4)
    crossing(dense(rng), comment="dense")
    crossing(lone_jet(rng), comment="one jet", eg=0, jets=1)
    case.finish(traffic.empty())

    case.run()
    found = {crossing.block: crossing.physics for crossing in case.model.crossings}
    for block, (eg, jets, comment) in intents.items():
        physics = found[block]
        if len(physics.eg_objects) != eg or len(physics.jets) != jets:
            raise ModelError(f"sparse: block {block} ({comment}) gives "
                             f"{len(physics.eg_objects)} e/γ objects and {len(physics.jets)} jets")
    case.notes.append(f"{len(found)} crossings, {len(intents)} with one e/γ candidate or one jet "
                      "alone, checked in the model before the case was written")
    return case


# accepts around a reset are placed for a sink taking one beat in this many cycles
RESET_SINK = {"always": 2, "random": 3}
RESET_CYCLES = 5


class ResetRuns:
    """Runs from a crossing-zero, each but the last ended by a reset in mid-traffic, every
    crossing chosen against the last one written on its pipeline row, in its own run or in one
    before a reset. A run's last crossing carries no frames, so that none runs into the reset."""

    def __init__(self, case, pattern):
        self.case = case
        self.factor = RESET_SINK[pattern]
        self.last = {}
        self.runs = 0
        self.accepts = []
        self.counts = {"error": 0, "before": 0, "same": 0}
        self.pairs = {}

    def choose(self, number, last):
        rng = self.case.rng
        prior = self.last.get(number % geo.PIPE_DEPTH)
        if last:
            kind, raw, used = EMPTY, None, None
        else:
            if prior is None or prior[0] == DENSE and self.runs == 0:
                kind = str(rng.choice([DENSE, SPARSE, EMPTY], p=[0.85, 0.1, 0.05]))
            elif prior[0] == DENSE:
                kind = SPARSE if rng.random() < 0.65 else EMPTY
            else:
                kind = DENSE if rng.random() < 0.5 else SPARSE
            raw, used = sparse_grid(rng, prior[2] if prior else None) if kind == SPARSE \
                else (None, None)
            if kind == DENSE:
                raw = dense(rng)
            elif kind == EMPTY:
                raw = traffic.empty()
        self.last[number % geo.PIPE_DEPTH] = (kind, self.runs, used)
        return kind, raw, prior

    def run(self, length, first, commits, forced, placed, final=False):
        """One run of `length` slots with READOUT `first` (L, W) at the crossing-zero, commits
        written in slot k and in force from k + 2, the forced accepts, and accepts placed in the
        slots of `placed` where the slow sink leaves room."""
        case = self.case
        reach = geo.PIPE_DEPTH - 32 if geo.PIPE_DEPTH >= 64 else 4
        capacity = 4 * geo.DERAND_EVENTS

        grids, kinds, priors, setting = [], [], [], []
        current, pending = first, {}
        for number in range(length):
            current = pending.pop(number, current)
            setting.append(current)
            if number in commits:
                pending[number + 2] = commits[number]
            kind, raw, prior = self.choose(number, number == length - 1 and not final)
            grids.append(raw)
            kinds.append(kind)
            priors.append(prior)

        def window(number):
            latency, size = setting[number]
            size = size or 1
            slots = range(number - latency, number - latency + size)
            error = any(x < 0 or not 4 <= number - x <= reach for x in slots)
            return slots, error

        def interesting(number):
            slots, error = window(number)
            return error or any(priors[x] is not None and (priors[x][1] < self.runs
                                                           or priors[x][0] != kinds[x]
                                                           or kinds[x] == SPARSE)
                                for x in slots)

        # every accept is checked against the slow sink, which a reset empties
        accepts, held, sink, last = {}, [], 0, -3
        for number in range(length):
            if number not in forced:
                if number not in placed or number - last < 3 or min(
                        (abs(number - other) for other in forced), default=9) < 3:
                    continue
                if not (interesting(number) or number - last >= 20):
                    continue
            slots, error = window(number)
            size = 1 if error else setting[number][1] or 1
            cycle = geo.PHASES * number
            occupancy = sum(crossings for end, crossings in held if end > cycle)
            # placed accepts leave half of the derandomizer to the forced ones
            limit = capacity - SPARE_CROSSINGS if number in forced else capacity // 2
            if occupancy + size > limit:
                if number in forced:
                    raise ModelError(f"{case.name}: the forced accept in slot {number} of run "
                                     f"{self.runs} does not fit beside {occupancy} crossings")
                continue
            beats = 1 if error else 1 + sum(record_beats(grids[x]) for x in slots)
            sink = max(sink, cycle + COPY_CYCLES) + self.factor * beats
            held.append((sink, size))
            accepts[number] = size
            last = number
            if error:
                self.counts["error"] += 1
                continue
            for x in slots:
                if priors[x] is None:
                    continue
                self.counts["before" if priors[x][1] < self.runs else "same"] += 1
                pair = f"{kinds[x]} after {priors[x][0]}"
                self.pairs[pair] = self.pairs.get(pair, 0) + 1

        # crossing-zero in the first slot, in the first cycle after a reset
        emitted = grids if not final else grids[:-1]
        for number, raw in enumerate(emitted):
            fc = (1 if number == 0 else 0) | (ACCEPT if number in accepts else 0)
            fc |= 2 if number - 1 in commits else 0
            comment = kinds[number] if raw is not None else "no frames, reset follows"
            slot = case.slot(raw, fc=fc, comment=comment)
            if number == 0 and self.runs:
                case.apb_read(slot, 0, regs.ID, regs.CHIP_ID, 0)
            if number in commits:
                case.commit_window(slot, *commits[number])
        self.accepts += list(accepts.values())
        self.runs += 1
        if final:
            case.close(grids[-1], accepts=self.accepts)
        else:
            case.stim.reset(RESET_CYCLES)
        return accepts

    def note(self):
        return (f"{self.runs} runs, {len(self.accepts)} accepts, {self.counts['error']} windows "
                f"in error, {self.counts['before']} crossings read whose row was last written "
                f"before a reset and {self.counts['same']} after one in the same run: "
                + ", ".join(f"{self.pairs[pair]} {pair}" for pair in sorted(self.pairs)))


def check_reset_margin(case, factor):
    """The kept accepts of the model against the slow sink, run by run."""
    capacity = 4 * geo.DERAND_EVENTS
    held, sink, reset = [], 0, None
    for event in case.readout.events:
        if event.dropped:
            raise ModelError(f"{case.name}: accept {event.number} is dropped")
        if event.reset != reset:
            held, sink, reset = [], 0, event.reset
        size = 1 if event.error else event.window
        occupancy = sum(crossings for end, crossings in held if end > event.cycle)
        if occupancy + size > capacity:
            raise ModelError(f"{case.name}: the accept at cycle {event.cycle} would not fit "
                             f"beside {occupancy} crossings with a slow sink")
        sink = max(sink, event.cycle + COPY_CYCLES) + factor * len(event.beats)
        held.append((sink, size))


def reset_stale(name, seed, pattern):
    from . import gen

    full = geo.CURRENT is geo.FULL
    case = ReadoutCase(name, seed, Ready(pattern, 0, 0))
    settings = gen.menu_settings(case.rng)
    first = (8, 3) if full else (4, 1)
    settings[regs.READOUT] = readout_value(*first)
    case.start(settings)
    case.skew = case.rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    runs = ResetRuns(case, pattern)
    idle = (regs.shadow_reset()[regs.READOUT] & 0x1FF, regs.shadow_reset()[regs.READOUT] >> 16)

    if full:
        # the pipeline written all over before each reset, then windows that reach rows last
        # written before it, at L 8 and at the far end of the window range
        length = geo.PIPE_DEPTH + 48
        runs.run(length, first, {}, {length - 7, length - 4, length - 1},
                 range(12, length - 60))
        far = set(range(110, 477, 37)) | {477, 480, 483}
        runs.run(length, idle, {1: (8, 2), 100: (480, 3)},
                 {0, 4, 8, 11, length - 4, length - 1} | far,
                 set(range(14, 96)) | set(range(486, length - 60)))
        runs.run(60, idle, {1: (8, 1)}, {0, 4, 8, 11}, range(14, 58), final=True)
    else:
        # the four rows read in turn right after a reset, and at L 4 before it
        runs.run(40, first, {}, {33, 36, 39}, range(4, 28))
        for forced in ({0, 4, 7}, {0, 3, 6}, {0, 5, 8}):
            runs.run(20, idle, {1: (4, 1)}, forced | {13, 16, 19}, range(10, 12))
        runs.run(20, idle, {1: (4, 1)}, {0, 4, 7}, range(10, 18), final=True)
    case.notes.append(f"ready {pattern}, a reset of {RESET_CYCLES} cycles after each run but the "
                      "last, with events in flight and copies pending, and a crossing-zero "
                      "with an accept in the first cycle after it")
    case.notes.append(runs.note())
    case.run()
    check_reset_margin(case, RESET_SINK[pattern])
    return case


@test
def readout_reset_stale():
    return reset_stale("readout_reset_stale", 121, "always")


@test
def readout_reset_stale_random():
    return reset_stale("readout_reset_stale_random", 122, "random")
