import numpy as np

from . import geometry as geo
from . import physics
from . import regs
from .chip import ModelError
from .gen_monitor import committed, done, helpers, new_case, read_all, stop

PILEUP_RETUNE_TESTS = {}

CROSSING_ZERO = 1
RESYNC = 2
ENABLE = 1
JET_SEED = 20
LOST = (geo.STATUS_CRC, geo.STATUS_BCID, geo.STATUS_DOWN, geo.STATUS_MASKED)

# crossings on each side of a commit whose frame must differ under the settings across it
SPAN = 6
TRIES = 400


def test(function):
    PILEUP_RETUNE_TESTS[function.__name__] = function
    return function


def pileup(enable, quiet, minimum, fallback):
    return {regs.PILEUP_CTRL: quiet << 16 | minimum << 8 | int(enable),
            regs.PILEUP_FALLBACK: fallback}


def base_settings():
    return {regs.JET_SEED: JET_SEED}


def supers_shape():
    return geo.ROWS // 2, geo.COLS // 2


def jet_rows():
    low = geo.HALO // 2
    return range(low, low + geo.CORE // 2)


# independent estimate

def super_sums(towers):
    rows, columns = supers_shape()
    return towers.tower_et.reshape(rows, 2, columns, 2).sum(axis=(1, 3))


def excluded_supers(status):
    rows, columns = supers_shape()
    lost = np.isin(np.asarray(status), LOST)
    excluded = np.zeros((rows, columns), dtype=bool)
    for i in range(rows):
        for j in range(columns):
            first = rows * (2 * j % 3) + i
            second = rows * ((2 * j + 1) % 3) + i
            excluded[i, j] = lost[first] or lost[second]
    return excluded


def estimate(sums, excluded, settings):
    """P, Nq and the fallback flag of one crossing from its super-tower sums."""
    if not settings.pileup_enable:
        return 0, 0, False
    quiet = ~excluded & (sums < settings.pileup_quiet)
    count = int(quiet.sum())
    total = int(sums[quiet].sum())
    if count == 0 or count < settings.pileup_min_count:
        return settings.pileup_fallback, count, True
    reciprocal = (9 * 65536 + count // 2) // count
    return (total * reciprocal + 32768) >> 16, count, False


def centre(position):
    low, size = geo.HALO // 2, geo.CORE // 2
    return low + position // size, low + position % size


def disabled(settings):
    shadow = dict(settings.shadow)
    shadow[regs.PILEUP_CTRL] &= ~ENABLE
    return regs.Settings.from_shadow(shadow)


class Frame:
    """The frame of a crossing, built from the jets of the release and an estimate computed
    here apart from the model."""

    def __init__(self, raw, status, settings):
        release = physics.process(raw, status, disabled(settings))
        towers = release.towers
        self.sums = super_sums(towers)
        self.excluded = excluded_supers(status)
        self.pileup, self.count, self.fallback = estimate(self.sums, self.excluded, settings)
        self.found = physics.jets(towers, settings)
        self.ranked = sorted(self.found, key=lambda jet: (-jet[1], jet[0]))
        payload = list(release.payload)
        for index in range(physics.JET_OBJECTS):
            payload[12 + index] = 0
        self.reported = []
        for index, (position, window, saturated) in enumerate(self.ranked[:physics.JET_OBJECTS]):
            if window <= self.pileup:
                continue
            i, j = centre(position)
            flag = settings.pileup_enable and bool(self.excluded[i - 1:i + 2, j - 1:j + 2].any())
            et = window - self.pileup
            payload[12 + index] = (1 << 31 | flag << 26 | position << 20 | saturated << 19 | et)
            self.reported.append((position, et, saturated, flag))
        payload[24] = (release.payload[24] & 0xF | self.pileup << 4 | self.count << 20
                       | self.fallback << 28)
        self.payload = payload
        self.bad_any = release.bad_any
        self.flag_any = bool(any(word >> 14 & 1 for word in payload[:12])
                             or any(word >> 19 & 1 for word in payload[12:20])
                             or any(word >> 20 & 3 for word in payload[20:23]))

    def words(self, bcid, epoch, selfcheck):
        return physics.frame_words(self, bcid, epoch, selfcheck)


def check_frames(case):
    """Every model frame against the one built here, which are returned in crossing order."""
    frames = []
    for crossing in case.model.crossings:
        frame = Frame(crossing.raw, crossing.status, crossing.settings)
        words = frame.words(crossing.bcid, crossing.epoch, int(crossing.settings.selfcheck))
        if words != crossing.words:
            differ = [index for index, (a, b) in enumerate(zip(words, crossing.words)) if a != b]
            raise ModelError(f"{case.name}: block {crossing.block}: the model frame differs from "
                             f"the estimate of the generator in words {differ}")
        frames.append(frame)
    return frames


# towers from super-tower sums

class Filler:
    """Raw codes for given tower ET values under the reset row factors."""

    def __init__(self, settings):
        em, had = settings.layer_tables()
        if not ((em == em[0]).all() and (had == had[0]).all()):
            raise ModelError("the filler needs the same row factors on every row")
        em_et, had_et = em[0][:0xFF], had[0][:0xFF]
        total = em_et[:, None] + had_et[None, :]
        self.code = {}
        for em_code, had_code in zip(*np.unravel_index(np.argsort(total, axis=None,
                                                                  kind="stable"), total.shape)):
            self.code.setdefault(int(total[em_code, had_code]), (int(em_code), int(had_code)))
        self.values = np.array(sorted(self.code))
        self.saturated_et = int(had[0][0xFF])
        gaps = np.flatnonzero(np.diff(self.values) > 1)
        self.dense = int(self.values[gaps[0]]) if gaps.size else int(self.values[-1])

    def split(self, value, towers):
        """Tower ET values of one super-tower. Every value up to the dense limit has a code,
        and above it the codes leave gaps, so the last two towers are searched together."""
        parts = []
        for left in range(towers, 1, -1):
            if value <= self.dense * left:
                part = -(-value // left)
            elif left > 2:
                part = min(value, int(self.values[-1]))
                part = int(self.values[np.searchsorted(self.values, part, side="right") - 1])
            else:
                part = next((int(high) for high in self.values[::-1]
                             if high <= value and value - high in self.code), None)
                if part is None:
                    raise ModelError(f"no tower codes give a super-tower sum of {value}")
            parts.append(part)
            value -= part
        if value not in self.code:
            raise ModelError(f"no tower codes give a super-tower sum of {value}")
        return parts + [value]

    def fill(self, raw, sums, saturated=()):
        for i, j in np.ndindex(sums.shape):
            value = int(sums[i, j])
            towers = [(2 * i + row, 2 * j + column) for row in (0, 1) for column in (0, 1)]
            if (i, j) in saturated:
                # a saturated HAD layer, so that no e/γ object takes the flag
                row, column = towers.pop(0)
                raw[row, column] = 0xFF00
                value -= self.saturated_et
            if value < 0:
                raise ModelError(f"super-tower ({i}, {j}) cannot hold a saturated tower")
            for (row, column), part in zip(towers, self.split(value, len(towers))):
                em, had = self.code[part]
                raw[row, column] = had << 8 | em
        return raw


def grid(value=0):
    return np.full(supers_shape(), value, dtype=np.int64)


def raw_of(filler, sums, saturated=()):
    raw = np.zeros((geo.ROWS, geo.COLS), dtype=np.uint32)
    return filler.fill(raw, sums, saturated)


def core_cells():
    return [(i, j) for i in jet_rows() for j in jet_rows()]


def spaced_cells(rng, count, gap=2):
    """Core super-towers at least gap apart in both directions where possible."""
    chosen = []
    for cell in rng.permutation(len(core_cells())):
        i, j = core_cells()[int(cell)]
        if all(max(abs(i - a), abs(j - b)) >= gap for a, b in chosen):
            chosen.append((i, j))
        if len(chosen) == count:
            break
    return chosen


# commits under traffic

class Schedule:
    """Slot blocks with their fast commands and accesses, laid out before the traffic."""

    def __init__(self):
        self.accesses = {}
        self.fast = {0: CROSSING_ZERO}
        self.first_of = [0]
        self.commit = None

    def book(self, block, kind, phase, address, value, err):
        self.accesses.setdefault(block, []).append((kind, phase, address, value, err))

    def retune(self, rng, values, deferred, gap=8, first=4):
        """Shadow writes, a commit request and a refused write, then the resync. A deferred
        retune is written right after the previous commit, so that its resync is too soon."""
        pending = list(values.items())
        deferred = deferred and self.commit is not None
        start = self.commit + 1 if deferred else (self.commit + gap if self.commit else first)
        block = start
        while pending:
            for phase in (1, 3, 5, 7):
                if pending:
                    address, value = pending.pop(0)
                    self.book(block, "write", phase, address, value, 0)
            block += 1
        victim = next(iter(values))
        self.book(block, "write", 1, regs.CTRL, regs.CTRL_COMMIT_REQUEST, 0)
        self.book(block, "read", 3, regs.CTRL, 1, 0)
        self.book(block, "write", 5, victim, values[victim] ^ 0x3, 1)
        self.book(block, "read", 7, victim, regs.readback(victim, values[victim]), 0)
        if deferred:
            resync = block + 1
            self.fast[resync] = RESYNC
            self.fast[resync + 1] = RESYNC
            commit = self.commit + 6
            if resync >= commit:
                raise ModelError(f"the resync of block {resync} is not deferred")
        else:
            resync = block + 1 + int(rng.integers(0, 3))
            self.fast[resync] = RESYNC
            commit = resync
        self.commit = commit
        self.book(resync + 1, "read", 4, regs.STATUS, None, 0)
        self.first_of.append(commit + 1)
        return resync, commit + 1

    def menu_of(self, total):
        return [sum(1 for first in self.first_of[1:] if first <= number) for number in range(total)]

    def emit(self, case, number, raw, comment=""):
        if number == 0:
            comment = comment or "crossing-zero"
        slot = case.slot(raw, fc=self.fast.get(number, 0), comment=comment)
        for kind, phase, address, value, err in self.accesses.get(number, ()):
            if kind == "write":
                case.apb_write(slot, phase, address, value, err=err)
            else:
                case.apb_read(slot, phase, address, value, err)
        return slot


def check_menus(case, settings, menu_of):
    for number, crossing in enumerate(case.model.crossings[:len(menu_of)]):
        if crossing.settings is not settings[menu_of[number]]:
            raise ModelError(f"{case.name}: crossing {number} runs under settings "
                             f"{crossing.settings.ident}, the case means menu "
                             f"{menu_of[number]}")


def finish(case, raw):
    stop(case, raw)
    read_all(case, [regs.COMMIT_COUNT, regs.DEFER_COUNT, regs.REFUSED_COUNT, regs.STATUS])
    case.stim.end(24)
    done(case)
    return check_frames(case)


def summary(frames):
    found = sum(len(frame.found) for frame in frames)
    reported = sum(len(frame.reported) for frame in frames)
    fallback = sum(frame.fallback for frame in frames)
    flagged = sum(any(flag for *_, flag in frame.reported) for frame in frames)
    return (f"pile-up: {found} jets found, {reported} reported, {fallback} crossings on the "
            f"fallback, {flagged} with an excluded jet")


# 1. every jet dropped, more than eight found and fewer reported, one survivor

def ring_layout(rng):
    """A quiet outer ring of the grid at one sum, empty inside, so that a jet window in the
    core holds nothing but its own peak."""
    sums = grid(int(rng.integers(50, 100)))
    sums[1:-1, 1:-1] = 0
    return sums


def place(sums, cells, values):
    for (i, j), value in zip(cells, values):
        sums[i, j] = value


def fixed_pileup(sums, cells, settings, excluded=None):
    # peaks at the quiet threshold or above are not quiet, so P does not depend on them
    trial = sums.copy()
    place(trial, cells, [settings.pileup_quiet] * len(cells))
    if excluded is None:
        excluded = np.zeros(trial.shape, dtype=bool)
    return estimate(trial, excluded, settings)[0]


def faulty_link(rng):
    """A link of a core row pair with a CRC error, and the super-towers it excludes."""
    rows = supers_shape()[0]
    link = rows * int(rng.integers(0, 3)) + int(rng.choice(list(jet_rows())))
    status = np.zeros(geo.LINKS, dtype=np.int64)
    status[link] = geo.STATUS_CRC
    return link, excluded_supers(status)


@test
def pileup_drop_all():
    gen = helpers()
    case = new_case("pileup_drop_all", 171)
    rng = case.rng
    start = {**base_settings(), **pileup(True, 100, 20, 500)}
    case.start(start)
    case.skew = gen.spread_skews(rng)
    settings = committed(start)
    filler = Filler(settings)
    plateau = {**start, **pileup(True, 100, 20, 4000)}
    schedule = Schedule()
    schedule.retune(rng, {regs.PILEUP_FALLBACK: 4000}, False, first=30)
    first_plateau = schedule.first_of[-1]

    # every fourth ring crossing has a CRC error on one core link, whose super-towers are
    # excluded and hold no peak, so jets beside them carry the excluded flag
    lost = {}

    def ring_cells(count, excluded):
        cells = [cell for cell in spaced_cells(rng, 16) if not excluded[cell]]
        return cells[:count]

    def lost_for(number):
        link, excluded = faulty_link(rng) if number % 4 == 3 else (None, None)
        if link is not None:
            lost[number] = link
        return excluded if excluded is not None else np.zeros(supers_shape(), dtype=bool)

    def ring_all_dropped(excluded):
        sums = ring_layout(rng)
        quiet = ring_cells(int(rng.integers(1, 4)), excluded)
        place(sums, quiet, [int(rng.integers(JET_SEED, 100)) for _ in quiet])
        cells = [cell for cell in ring_cells(12, excluded) if cell not in quiet][:3]
        cells = [cell for cell in cells if all(max(abs(cell[0] - a), abs(cell[1] - b)) >= 2
                                                for a, b in quiet)]
        pileup = fixed_pileup(sums, cells, settings, excluded)
        place(sums, cells, [int(rng.integers(100, pileup + 1)) for _ in cells])
        return sums, (0, 1)

    def ring_many(excluded):
        sums = ring_layout(rng)
        cells = ring_cells(int(rng.integers(9, 13)), excluded)
        if len(cells) < 9:
            raise ModelError(f"room for {len(cells)} jets")
        count = len(cells)
        pileup = fixed_pileup(sums, cells, settings, excluded)
        kept = int(rng.integers(1, 8))
        values = [pileup + 1 + int(rng.integers(0, 300)) for _ in range(kept)]
        values += [int(rng.integers(100, pileup + 1)) for _ in range(count - kept - 1)]
        place(sums, cells, values + [pileup])
        return sums, (kept, count)

    def ring_one(excluded):
        sums = ring_layout(rng)
        cells = ring_cells(3, excluded)
        pileup = fixed_pileup(sums, cells, settings, excluded)
        place(sums, cells, (pileup + 1, pileup, pileup - 1))
        return sums, (1, 3)

    def plateau_layout(values):
        # a flat field at the quiet threshold holds no jet and is not quiet, so P is the
        # fallback, and a few empty halo super-towers keep Nq nonzero
        sums = grid(100)
        sums[0, :int(rng.integers(1, 10))] = 0
        cells = spaced_cells(rng, len(values))
        if len(cells) < len(values):
            raise ModelError(f"room for {len(cells)} of {len(values)} jets")
        place(sums, cells, values)
        return sums

    def plateau_all_dropped(_):
        count = int(rng.integers(3, 12))
        return plateau_layout([int(rng.integers(101, 3201)) for _ in range(count)]), (0, 1)

    def plateau_many(_):
        count = int(rng.integers(9, 14))
        kept = int(rng.integers(1, 8))
        values = [int(rng.integers(3201, 6000)) for _ in range(kept)]
        values += [int(rng.integers(101, 3201)) for _ in range(count - kept)]
        return plateau_layout(values), (kept, count)

    def plateau_one(_):
        count = int(rng.integers(9, 12))
        values = [3201, 3200] + [int(rng.integers(101, 3200)) for _ in range(count - 2)]
        return plateau_layout(values), (1, count)

    kinds = ((ring_all_dropped, ring_many, ring_one),
             (plateau_all_dropped, plateau_many, plateau_one))
    total = first_plateau + 36
    intents = []
    for number in range(total):
        ring = number < first_plateau
        maker = kinds[int(not ring)][number % 3]
        sums, intent = maker(lost_for(number) if ring else None)
        intents.append((maker.__name__, intent))
        slot = schedule.emit(case, number, raw_of(filler, sums), comment=maker.__name__)
        if number in lost:
            case.frame(slot, lost[number]).crcxor = int(rng.integers(1, 0x10000))
    frames = finish(case, raw_of(filler, grid()))
    check_menus(case, [settings, committed(plateau)], schedule.menu_of(total))

    # each crossing reports what it was built for
    shown = {"none": 0, "fewer": 0, "one": 0}
    for number, ((name, (kept, among)), frame) in enumerate(zip(intents, frames)):
        found, reported = len(frame.found), len(frame.reported)
        if reported != kept or found < among or (among > 8 and found <= 8):
            raise ModelError(f"pileup_drop_all: crossing {number} ({name}) finds {found} jets "
                             f"and reports {reported}, meant {kept} of {among}")
        shown["none" if kept == 0 else "one" if kept == 1 else "fewer"] += 1
    flagged = sum(flag for frame in frames for *_, flag in frame.reported)
    if not flagged:
        raise ModelError("pileup_drop_all: no reported jet carries the excluded flag")
    case.notes.append(f"{shown['none']} crossings drop every jet, {shown['one']} report one, "
                      f"{shown['fewer']} report fewer than they find")
    case.notes.append(summary(frames))
    return case


# 2. equal W, order by position, saturated windows

@test
def pileup_plateau():
    gen = helpers()
    case = new_case("pileup_plateau", 172)
    rng = case.rng
    start = {**base_settings(), **pileup(True, 100, 20, 600)}
    case.start(start)
    case.skew = gen.spread_skews(rng)
    settings = committed(start)
    filler = Filler(settings)
    schedule = Schedule()

    def equal_peaks(offset):
        # every tie at W = P + offset, so all are reported, or all dropped for offset 0
        sums = ring_layout(rng)
        cells = spaced_cells(rng, int(rng.integers(2, 12)))
        pileup = fixed_pileup(sums, cells, settings)
        place(sums, cells, [pileup + offset] * len(cells))
        return sums, ()

    def equal_windows():
        # the same W from a peak alone and from a peak with a partner right or lower right
        sums = ring_layout(rng)
        cells = spaced_cells(rng, int(rng.integers(3, 9)), gap=3)
        pileup = fixed_pileup(sums, cells, settings)
        window = pileup + int(rng.integers(200, 600))
        for i, j in cells:
            partner = int(rng.integers(100, window // 2 + 1)) if rng.random() < 0.7 else 0
            sums[i, j] = window - partner
            if partner:
                sums[i + int(rng.integers(0, 2)), j + 1] = partner
        return sums, ()

    def saturated_window():
        sums = ring_layout(rng)
        cells = spaced_cells(rng, int(rng.integers(2, 6)), gap=3)
        marked = []
        for index, (i, j) in enumerate(cells):
            sums[i, j] = filler.saturated_et + int(rng.integers(0, 3000))
            if index % 2 == 0:
                marked.append((i, j))
            else:
                # the saturated tower sits beside the centre
                sums[i, j + 1] = filler.saturated_et
                sums[i, j] += filler.saturated_et + 1
                marked.append((i, j + 1))
        return sums, tuple(marked)

    makers = (lambda: equal_peaks(int(rng.integers(1, 300))), lambda: equal_peaks(0),
              lambda: equal_peaks(1), equal_windows, saturated_window)
    names = ("equal W above P", "equal W at P", "equal W at P + 1", "equal W, other shapes",
             "saturated window")
    total = 40
    intents = []
    for number in range(total):
        kind = number % len(makers)
        sums, saturated = makers[kind]()
        intents.append(names[kind])
        schedule.emit(case, number, raw_of(filler, sums, saturated), comment=names[kind])
    frames = finish(case, raw_of(filler, grid()))

    ties = saturated_jets = 0
    for number, (name, frame) in enumerate(zip(intents, frames)):
        windows = [window for _, window, _ in frame.ranked[:physics.JET_OBJECTS]]
        tied = len(windows) - len(set(windows))
        problem = None
        if name.startswith("equal") and tied == 0:
            problem = "holds no tie"
        elif name == "equal W at P" and (frame.reported or not frame.found):
            problem = "reports a jet at W = P"
        elif name == "equal W at P + 1" and any(et != 1 for _, et, _, _ in frame.reported):
            problem = "reports an ET other than 1"
        elif name == "saturated window" and not all(sat for _, _, sat, _ in frame.reported):
            problem = "reports a jet without its saturation flag"
        if problem:
            raise ModelError(f"pileup_plateau: crossing {number} ({name}) {problem}")
        ties += tied
        saturated_jets += sum(sat for _, _, sat, _ in frame.reported)
    case.notes.append(f"{ties} jets tied with the one ahead of them, {saturated_jets} saturated "
                      "jets reported")
    case.notes.append(summary(frames))
    return case


# 3. widths at their limits, MIN_COUNT 0 and 255, FALLBACK 65535 and 0

LIMIT = 4094


def highest_pileup():
    """The largest P of quiet sums at the limit and the count that gives it. The rounding of R
    lifts it above nine times the limit for some counts."""
    return max(((count * LIMIT * ((9 * 65536 + count // 2) // count) + 32768) >> 16, count)
               for count in range(1, geo.GROUPS + 1))


@test
def pileup_limits():
    gen = helpers()
    case = new_case("pileup_limits", 173)
    rng = case.rng
    supers = geo.GROUPS
    minimum = max(2, 2 * supers // 3)
    menus = [pileup(True, 4095, 1, 0), pileup(True, 4095, 0, 65535), pileup(True, 4095, 255, 0),
             pileup(True, 4095, 255, 65535), pileup(True, 200, minimum, 777)]
    start = {**base_settings(), **menus[0]}
    case.start(start)
    case.skew = gen.spread_skews(rng)
    filler = Filler(committed(start))
    schedule = Schedule()
    for values in menus[1:]:
        schedule.retune(rng, values, False)
    first_of = schedule.first_of
    highest, highest_count = highest_pileup()
    intents = []

    def flat(value):
        return grid(value), f"every S at {value}"

    def raised(value=LIMIT):
        # one to three jets over the field, not quiet, so Nq drops by one each
        sums = grid(value)
        count = int(rng.integers(1, 4)) if geo.CORE > 2 else 1
        for i, j in spaced_cells(rng, count, gap=3):
            sums[i, j] = int(rng.integers(4095, 27000))
        return sums, f"{count} jets over S {value}"

    def quiet_count(count, low=LIMIT, busy=5000):
        # count quiet super-towers, the others busy and flat
        sums = grid(busy)
        cells = rng.permutation(supers)[:count]
        for cell in cells:
            sums.flat[int(cell)] = low
        return sums, f"Nq {count}"

    def single_quiet():
        sums = grid(4095)
        sums.flat[int(rng.integers(0, supers))] = int(rng.integers(0, 4095))
        return sums, "Nq 1"

    edge_cells = []
    saturated_cells = []

    def fallback_edges():
        # windows at 65535 and 65536 on a busy field with nothing quiet
        sums = grid(5000)
        for i, j in spaced_cells(rng, 2, gap=4):
            sums[i, j] = 65535 + len(edge_cells) % 2 - 8 * 5000
            edge_cells.append((i, j))
        return sums, "W at the fallback"

    def dropped_saturated():
        # a jet on the core edge whose window takes a saturated halo tower, dropped by the
        # fallback, so that nothing in the payload is saturated
        sums = grid(0)
        i, j = centre(0)
        sums[i, j] = 27000
        sums[i - 1, j] = filler.saturated_et
        saturated_cells.append((i - 1, j))
        return sums, "saturated jet dropped"

    def step(menu):
        if menu == 0:
            return (lambda: flat(LIMIT), raised, lambda: flat(4095),
                    lambda: quiet_count(int(rng.integers(1, supers))),
                    lambda: quiet_count(highest_count))
        if menu == 1:
            return (single_quiet, lambda: flat(4095), fallback_edges, lambda: raised(5000))
        if menu == 2:
            return (lambda: flat(LIMIT), raised, fallback_edges, lambda: flat(0))
        if menu == 3:
            return (lambda: flat(LIMIT), raised, fallback_edges, dropped_saturated)
        return tuple(lambda shift=shift: quiet_count(minimum + shift, low=int(rng.integers(0, 200)),
                                                     busy=200)
                     for shift in (-1, 0, 1))

    total = first_of[-1] + 12
    menu_of = schedule.menu_of(total)
    for number in range(total):
        makers = step(menu_of[number])
        sums, intent = makers[number % len(makers)]()
        intents.append(intent)
        schedule.emit(case, number, raw_of(filler, sums, saturated_cells), comment=intent)
        saturated_cells.clear()
    frames = finish(case, raw_of(filler, grid()))
    check_menus(case, [committed({**start, **menu}) for menu in menus], menu_of)
    frames = frames[:total]

    # the limits are reached
    full = [frame for frame in frames if frame.count == supers and not frame.fallback]
    if not full or any(frame.pileup != 9 * LIMIT or int(frame.sums.sum()) != supers * LIMIT
                       for frame in full):
        raise ModelError("pileup_limits: no crossing with every super-tower quiet at the limit "
                         "gives P 36846")
    top = max(frame.pileup for frame in frames if not frame.fallback)
    if top != highest:
        raise ModelError(f"pileup_limits: the highest estimate is {top}, not {highest}")
    for number, frame in enumerate(frames):
        menu = menu_of[number]
        if menu == 4:
            shift = [-1, 0, 1][number % 3]
            if frame.fallback != (shift < 0) or frame.count != minimum + shift:
                raise ModelError(f"pileup_limits: crossing {number} has Nq {frame.count}, "
                                 f"fallback {frame.fallback}")
        if menu in (2, 3) and not frame.fallback:
            raise ModelError(f"pileup_limits: crossing {number} uses the estimate with "
                             "MIN_COUNT 255")
    edges = [jet for number, frame in enumerate(frames) if menu_of[number] == 1
             for jet in frame.ranked if jet[1] in (65535, 65536)]
    if not all(window > 65535 and et == window - 65535 for number, frame in enumerate(frames)
               if menu_of[number] == 1 and frame.fallback
               for (_, window, _), (_, et, _, _) in zip(frame.ranked, frame.reported)):
        raise ModelError("pileup_limits: a jet reported under FALLBACK 65535 is not W - 65535")
    if {window for _, window, _ in edges} != {65535, 65536}:
        raise ModelError("pileup_limits: no window at 65535 and 65536 under FALLBACK 65535")
    hidden = [number for number, intent in enumerate(intents) if intent == "saturated jet dropped"]
    for number in hidden:
        frame = frames[number]
        if frame.reported or not frame.found or not frame.found[0][2] or frame.flag_any:
            raise ModelError(f"pileup_limits: crossing {number} does not drop its saturated jet "
                             "with nothing else saturated")
    case.notes.append(f"{len(hidden)} crossings drop a saturated jet, header status bit 1 clear")
    case.notes.append(f"{len(full)} crossings with P {9 * LIMIT} from Nq {supers}, highest P "
                      f"{highest} from Nq {highest_count}, {len(edges)} windows at 65535 or "
                      "65536 under FALLBACK 65535")
    case.notes.append(summary(frames))
    return case


# 4. commits of the pile-up settings at resyncs under traffic

# (change, deferred, values), the minimum counts as shares of the super-towers
RETUNES = (("enable", False, {"enable": True}),
           ("quiet threshold", False, {"quiet": 90}),
           ("minimum", True, {"minimum": 0.75}),
           ("fallback", False, {"fallback": 900}),
           ("disable", True, {"enable": False}),
           ("quiet threshold and fallback while disabled", False, {"quiet": 55,
                                                                   "fallback": 1200}),
           ("enable with new settings", False, {"enable": True, "quiet": 40, "minimum": 0.2,
                                                "fallback": 150}),
           ("quiet threshold and minimum", True, {"quiet": 75, "minimum": 0.5}),
           ("fallback", True, {"fallback": 0}),
           ("minimum", False, {"minimum": 0.9}),
           ("fallback", False, {"fallback": 2500}),
           ("disable", False, {"enable": False}),
           ("enable", True, {"enable": True}))


def pileup_registers(state):
    minimum = max(1, round(state["minimum"] * geo.GROUPS))
    return pileup(state["enable"], state["quiet"], minimum, state["fallback"])


def retune_traffic(rng, filler):
    """Super-towers around the quiet thresholds, a random share of them quiet, jets on top,
    and now and then a CRC error on one link."""
    rows, columns = supers_shape()
    share = float(rng.uniform(0.05, 1.0))
    quiet = rng.random((rows, columns)) < share
    sums = np.where(quiet, rng.integers(0, 100, (rows, columns)),
                    rng.integers(100, 400, (rows, columns)))
    for i, j in spaced_cells(rng, int(rng.integers(0, 4))):
        sums[i, j] = int(rng.integers(400, 3000))
    status = np.zeros(geo.LINKS, dtype=np.int64)
    faulty = None
    if rng.random() < 0.1:
        faulty = int(rng.integers(0, geo.LINKS))
        status[faulty] = geo.STATUS_CRC
    return raw_of(filler, sums), status, faulty


@test
def pileup_retune():
    gen = helpers()
    case = new_case("pileup_retune", 174)
    rng = case.rng
    state = {"enable": False, "quiet": 60, "minimum": 0.35, "fallback": 300}
    start = {**base_settings(), **pileup_registers(state)}
    case.start(start)
    case.skew = gen.spread_skews(rng)
    filler = Filler(committed(start))
    schedule = Schedule()
    menus = [start]
    for change, deferred, update in RETUNES:
        old = pileup_registers(state)
        state = {**state, **update}
        values = {address: value for address, value in pileup_registers(state).items()
                  if value != old[address]}
        resync, first = schedule.retune(rng, values, deferred)
        menus.append({**menus[-1], **values})
        case.notes.append(f"menu {len(menus) - 1}: {change}, resync in block {resync}, first "
                          f"crossing {first}" + (", deferred" if deferred and len(menus) > 2
                                                 else ""))
    first_of = schedule.first_of
    total = first_of[-1] + SPAN + 4
    settings = [committed(values) for values in menus]
    menu_of = schedule.menu_of(total)

    # every crossing near a commit tells its menu from the one across it, and its estimate
    # differs from that of the crossing before it where both are enabled
    sensitive = {}
    unchanged = {}
    previous = None
    for number in range(total):
        own = menu_of[number]
        distance, index = min((number - first if number >= first else first - 1 - number, index)
                              for index, first in enumerate(first_of[1:], 1))
        other = index - 1 if own == index else index
        both_off = not (settings[own].pileup_enable or settings[other].pileup_enable)
        for _ in range(TRIES):
            raw, status, faulty = retune_traffic(rng, filler)
            frame = Frame(raw, status, settings[own])
            estimate_now = (frame.pileup, frame.count, frame.fallback)
            new_p = previous is None or not settings[own].pileup_enable or (
                estimate_now != previous)
            if distance < SPAN and both_off:
                unchanged[number] = other
            if (distance >= SPAN or both_off) and new_p:
                break
            if new_p and frame.payload != Frame(raw, status, settings[other]).payload:
                sensitive[number] = other
                break
        else:
            raise ModelError(f"pileup_retune: no traffic for crossing {number} in {TRIES} tries "
                             f"tells menu {own} from menu {other}")
        previous = estimate_now if settings[own].pileup_enable else None
        slot = schedule.emit(case, number, raw)
        if faulty is not None:
            case.frame(slot, faulty).crcxor = int(rng.integers(1, 0x10000))

    # a restart with subtraction enabled, so that no estimate may reach the crossings of the
    # next crossing-zero
    slot = case.slot(retune_traffic(rng, filler)[0], comment="restart")
    case.apb_write(slot, 2, regs.CTRL, regs.CTRL_RESTART, err=0)
    for _ in range(6):
        case.idle_slot(comment="drain")
    case.idle_slot(comment="waiting")
    for index in range(12):
        for _ in range(TRIES):
            raw, status, faulty = retune_traffic(rng, filler)
            frame = Frame(raw, status, settings[-1])
            estimate_now = (frame.pileup, frame.count, frame.fallback)
            if estimate_now != previous and (index or faulty is None):
                break
        previous = estimate_now
        slot = case.slot(raw, fc=CROSSING_ZERO if index == 0 else 0,
                         comment="crossing-zero after the restart" if index == 0 else "")
        if faulty is not None:
            case.frame(slot, faulty).crcxor = int(rng.integers(1, 0x10000))

    # a reset in mid-traffic with subtraction enabled, so the chip comes back disabled and the
    # settings return through a commit; frames at a skew above 0 would run into the reset
    prompt = [link for link in range(geo.LINKS) if case.skew[link] == 0]
    case.slot(retune_traffic(rng, filler)[0], links=prompt, comment="last block before reset")
    case.stim.reset(5)
    restore = {**base_settings(), **pileup_registers(state)}
    pending = list(restore.items())
    for index in range(24):
        fc = CROSSING_ZERO if index == 0 else RESYNC if index == 4 else 0
        slot = case.slot(retune_traffic(rng, filler)[0], fc=fc,
                         comment="crossing-zero after the reset" if index == 0 else
                         "resync after the reset" if fc else "")
        if index == 1:
            for phase in (1, 3, 5):
                address, value = pending.pop(0)
                case.apb_write(slot, phase, address, value, err=0)
        elif index == 2:
            case.apb_write(slot, 1, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
    frames = finish(case, raw_of(filler, grid()))
    check_menus(case, settings, menu_of)

    # the frame near a commit is that of its own menu and not that of the other
    for number, other in sensitive.items():
        crossing = case.model.crossings[number]
        own = physics.process(crossing.raw, crossing.status, crossing.settings).payload
        across = physics.process(crossing.raw, crossing.status, settings[other]).payload
        payload = [word for link in range(4) for word in crossing.words[9 * link + 1:9 * link + 9]]
        if payload != own or payload == across:
            raise ModelError(f"pileup_retune: crossing {number} does not tell menu "
                             f"{menu_of[number]} from menu {other}")
    for number, other in unchanged.items():
        crossing = case.model.crossings[number]
        across = physics.process(crossing.raw, crossing.status, settings[other]).payload
        if crossing.physics.payload != across:
            raise ModelError(f"pileup_retune: crossing {number} differs between menus "
                             f"{menu_of[number]} and {other}, both disabled")
    after_reset = [frame for crossing, frame in zip(case.model.crossings, frames)
                   if crossing.segment == case.model.crossings[-1].segment]
    if not (any(frame.count == 0 and not frame.fallback for frame in after_reset)
            and any(frame.count or frame.fallback for frame in after_reset)):
        raise ModelError("pileup_retune: the crossings after the reset are not disabled first "
                         "and enabled later")
    case.notes.append(f"{len(sensitive)} crossings near a commit differ under the menu across "
                      f"it, {len(unchanged)} near a commit made while disabled do not")
    case.notes.append(summary(frames))
    return case


# 5. nonzero pile-up settings with subtraction disabled, against the reset settings

def disabled_run(with_pileup):
    gen = helpers()
    case = new_case("pileup_disabled", 175)
    rng = case.rng
    skip = set() if with_pileup else {regs.PILEUP_CTRL, regs.PILEUP_FALLBACK}
    menu = gen.menu_settings(rng)
    masked = geo.LINKS - 1
    menu[regs.link_mask(masked // 32)] = 1 << masked % 32
    start = {**menu, **pileup(False, 300, 5, 4321)}
    case.start({address: value for address, value in start.items() if address not in skip})
    case.skew = gen.spread_skews(rng)

    schedule = Schedule()
    retunes = ({**pileup(False, 1000, 200, 65535)},
               {**pileup(False, 4095, 255, 1), regs.link_mask(0): 1 << 1})
    for values in retunes:
        schedule.retune(rng, values, False, gap=60)
    for block in schedule.accesses:
        schedule.accesses[block] = [access for access in schedule.accesses[block]
                                    if access[2] not in skip]
    zeros = range(0, 241, 60)
    for zero in zeros:
        schedule.fast[zero] = schedule.fast.get(zero, 0) | CROSSING_ZERO
    total = zeros[-1] + 40

    # random frame faults, and a link that drops and aligns again at the next crossing-zero
    quiet_link = 2 % geo.LINKS
    for number in range(total):
        raw = gen.physics_crossing(rng, number)
        slot = schedule.emit(case, number, raw, comment="crossing-zero" if number in zeros
                             else "")
        for link in range(geo.LINKS):
            draw = rng.random()
            if draw < 0.02:
                case.frame(slot, link).crcxor = int(rng.integers(1, 0x10000))
            elif draw < 0.04:
                case.frame(slot, link).bcid ^= 1 << int(rng.integers(0, 12))
        if 25 <= number < 32:
            case.drop(slot, quiet_link)
    stop(case, gen.physics_crossing(rng, total))
    read_all(case, [regs.COMMIT_COUNT, regs.STATUS])
    case.stim.end(24)
    done(case)
    return case


@test
def pileup_disabled():
    case = disabled_run(True)
    reset = disabled_run(False)
    crossings = case.model.crossings
    for crossing in crossings:
        own = crossing.settings
        if own.pileup_enable or not (own.pileup_quiet and own.pileup_min_count
                                     and own.pileup_fallback):
            raise ModelError(f"pileup_disabled: block {crossing.block} runs with pile-up "
                             "settings that the case does not mean")
    lines, reference = case.model.obj_lines(), reset.model.obj_lines()
    if lines != reference:
        first = next(index for index, (a, b) in enumerate(zip(lines, reference)) if a != b)
        raise ModelError(f"pileup_disabled: frame {first} differs from the run with the pile-up "
                         "registers at reset")
    # word 24 is the first payload word of object link 3
    if any(int(line.split()[2 + 28], 16) >> 4 for line in lines):
        raise ModelError("pileup_disabled: word 24 carries pile-up fields")
    frames = check_frames(case)
    bad = sum(crossing.physics.bad_any for crossing in crossings)
    case.notes.append(f"{len(lines)} frames equal to those with the pile-up registers at reset, "
                      f"{bad} crossings with a bad link, "
                      f"{sum(len(frame.found) for frame in frames)} jets")
    return case
