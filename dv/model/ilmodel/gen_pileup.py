import numpy as np

from . import geometry as geo
from . import regs
from . import traffic
from .case import Case
from .chip import ModelError

PILEUP_TESTS = {}

CROSSING_ZERO = 1
RESYNC = 2
TRIES = 400

# estimate constants and payload word indices
EXACT = 16
ROUNDING = 1 << 15
MEAN_SCALE = 9 << EXACT
JET_WORDS = range(12, 20)
PILEUP_WORD = 24


def test(function):
    PILEUP_TESTS[function.__name__] = function
    return function


def helpers():
    # gen imports this module, so its helpers are taken at run time
    from . import gen
    return gen


# settings

def pileup_ctrl(quiet, min_count, enable=True):
    return int(enable) | (min_count & 0xFF) << 8 | (quiet & 0xFFF) << 16


def pileup_settings(rng, quiet, min_count, fallback, unit_factors=False):
    values = helpers().menu_settings(rng)
    if unit_factors:
        for row in range(geo.ROWS):
            values[regs.row_factor(row)] = 0x03FF_03FF
    values[regs.PILEUP_CTRL] = pileup_ctrl(quiet, min_count)
    values[regs.PILEUP_FALLBACK] = fallback
    return values


def link_mask_values(links):
    mask = sum(1 << link for link in links)
    return {regs.link_mask(0): mask & 0xFFFF_FFFF, regs.link_mask(1): mask >> 32}


# independent arithmetic

def layer_et(code, factor):
    if code == 0xFF:
        return 4095, True
    exponent, mantissa = code >> 5, code & 0x1F
    energy = mantissa if exponent == 0 else (32 + mantissa) << (exponent - 1)
    return (energy * factor + 512) >> 10, False


def tower_link(row, column):
    return (geo.ROWS // 2) * (column % 3) + row // 2


def super_links(i, j):
    half = geo.ROWS // 2
    return half * (2 * j % 3) + i, half * ((2 * j + 1) % 3) + i


class Expected:
    """Tower ET, super-tower sums and the pile-up result of one crossing, from the raw codes,
    the factors written to the shadow and the link states that the case means."""

    def __init__(self, raw, values, dead=()):
        self.dead = set(dead)
        rows, columns = geo.ROWS // 2, geo.COLS // 2
        self.sums = np.zeros((rows, columns), dtype=np.int64)
        self.saturated = np.zeros((rows, columns), dtype=bool)
        for row in range(geo.ROWS):
            factor = values[regs.row_factor(row)]
            for column in range(geo.COLS):
                if tower_link(row, column) in self.dead:
                    continue
                code = int(raw[row, column])
                em, em_sat = layer_et(code & 0xFF, factor & 0x3FF)
                had, had_sat = layer_et(code >> 8 & 0xFF, factor >> 16 & 0x3FF)
                self.sums[row // 2, column // 2] += em + had
                self.saturated[row // 2, column // 2] |= em_sat or had_sat
        self.excluded = np.array([[any(link in self.dead for link in super_links(i, j))
                                   for j in range(columns)] for i in range(rows)])

    def estimate(self, quiet, min_count, fallback):
        chosen = ~self.excluded & (self.sums < quiet)
        count = int(chosen.sum())
        total = int(self.sums[chosen].sum())
        if count == 0 or count < min_count:
            return fallback, count, 1
        reciprocal = (MEAN_SCALE + count // 2) // count
        return (total * reciprocal + ROUNDING) >> EXACT, count, 0

    def busy(self, quiet):
        return int((~self.excluded & (self.sums >= quiet)).sum())

    def jets(self, seed, pileup):
        """The eight jet words, found on the raw sums and then reduced by P."""
        low, size = geo.HALO // 2, geo.CORE // 2
        sums = self.sums
        found = []
        for i in range(low, low + size):
            for j in range(low, low + size):
                centre = sums[i, j]
                if centre < seed:
                    continue
                if any(centre <= sums[i + di, j + dj]
                       for di, dj in ((-1, -1), (-1, 0), (-1, 1), (0, -1))):
                    continue
                if any(centre < sums[i + di, j + dj]
                       for di, dj in ((0, 1), (1, -1), (1, 0), (1, 1))):
                    continue
                window = int(sums[i - 1:i + 2, j - 1:j + 2].sum())
                saturated = bool(self.saturated[i - 1:i + 2, j - 1:j + 2].any())
                flag = any((geo.ROWS // 2) * m + row in self.dead
                           for m in range(3) for row in range(i - 1, i + 2))
                found.append((-window, size * (i - low) + (j - low), window, saturated, flag))
        words = []
        for _, position, window, saturated, flag in sorted(found)[:8]:
            if window > pileup:
                words.append(1 << 31 | flag << 26 | position << 20 | saturated << 19
                             | window - pileup)
            else:
                words.append(0)
        return words + [0] * (8 - len(words)), found


def payload(crossing, index):
    return crossing.words[9 * (index // 8) + 1 + index % 8]


def fields(word):
    return word >> 4 & 0xFFFF, word >> 20 & 0xFF, word >> 28 & 1


def check_word24(name, number, crossing, expected):
    seen = fields(payload(crossing, PILEUP_WORD))
    if seen != tuple(expected):
        raise ModelError(f"{name}: crossing {number} gives P {seen[0]}, Nq {seen[1]} and "
                         f"fallback {seen[2]} in word 24, the case works out P {expected[0]}, "
                         f"Nq {expected[1]} and fallback {expected[2]}")


def check_jets(name, number, crossing, expected):
    seen = [payload(crossing, index) for index in JET_WORDS]
    if seen != expected:
        listed = " ".join(f"{word:08x}" for word in seen)
        meant = " ".join(f"{word:08x}" for word in expected)
        raise ModelError(f"{name}: crossing {number} gives jet words {listed}, the case works "
                         f"out {meant}")


def check_status(name, number, crossing, meant):
    for link in range(geo.LINKS):
        state = meant.get(link, geo.STATUS_GOOD)
        if int(crossing.status[link]) != state:
            raise ModelError(f"{name}: link {link} has status {int(crossing.status[link])} in "
                             f"crossing {number}, the case means {state}")


# traffic

def background(raw, em, had=0):
    raw[:, :] = traffic.tower(em, had)
    return raw


def fill_super(raw, i, j, em, had=0):
    for row in (2 * i, 2 * i + 1):
        for column in (2 * j, 2 * j + 1):
            traffic.put(raw, row, column, em, had)


def spaced_cells(rng, count, rows, columns, gap=2):
    """Super-tower cells at least gap apart in both directions."""
    cells = []
    for _ in range(TRIES):
        if len(cells) == count:
            break
        cell = (int(rng.integers(*rows)), int(rng.integers(*columns)))
        if all(max(abs(cell[0] - i), abs(cell[1] - j)) >= gap for i, j in cells):
            cells.append(cell)
    return cells


def super_et(raw, i, j, factors):
    total = 0
    for row in (2 * i, 2 * i + 1):
        for column in (2 * j, 2 * j + 1):
            code = int(raw[row, column])
            total += (layer_et(code & 0xFF, factors[row] & 0x3FF)[0]
                      + layer_et(code >> 8, factors[row] >> 16 & 0x3FF)[0])
    return total


def quiet_super(rng, raw, i, j, factors, limit):
    """Random codes on the four towers, their sum below limit."""
    for _ in range(TRIES):
        energy = rng.dirichlet(np.ones(8)) * limit * float(rng.uniform(0.1, 1.0))
        codes = np.array([traffic.tower(traffic.code(energy[2 * k]),
                                        traffic.code(energy[2 * k + 1])) for k in range(4)])
        codes[rng.random(4) < 0.3] = 0
        raw[2 * i:2 * i + 2, 2 * j:2 * j + 2] = codes.reshape(2, 2)
        if super_et(raw, i, j, factors) < limit:
            return
    raise ModelError(f"no quiet codes for super-tower ({i}, {j}) below {limit}")


def busy_super(rng, raw, i, j, factors, limit):
    """A pile-up deposit in one tower of the super-tower, the sum at or above limit."""
    for _ in range(TRIES):
        row, column = 2 * i + int(rng.integers(2)), 2 * j + int(rng.integers(2))
        energy = limit * float(rng.uniform(1.0, 2.5)) + 1
        em = traffic.code(energy * float(rng.uniform(0.3, 0.9)))
        had = traffic.code(energy * float(rng.uniform(0.2, 0.8)))
        raw[row, column] = traffic.tower(em, had)
        if super_et(raw, i, j, factors) >= limit:
            return
    raise ModelError(f"no busy codes for super-tower ({i}, {j}) at {limit}")


def graded(rng, values, quiet, busy_count, level=1.0):
    """A crossing with exactly busy_count super-towers at or above the quiet threshold, chosen
    at random, and the others quiet with sums that grow with level."""
    factors = [values[regs.row_factor(row)] for row in range(geo.ROWS)]
    raw = traffic.empty()
    rows, columns = geo.ROWS // 2, geo.COLS // 2
    cells = rng.permutation(rows * columns)
    busy = set(int(cell) for cell in cells[:busy_count])
    for cell in range(rows * columns):
        i, j = divmod(cell, columns)
        if cell in busy:
            busy_super(rng, raw, i, j, factors, quiet)
        else:
            limit = max(1, min(quiet, int(round(quiet * level))))
            quiet_super(rng, raw, i, j, factors, limit)
    return raw


def run_case(case, total, plan, fast=None, edits=None):
    fast = fast or {}
    edits = edits or {}
    for number in range(total):
        slot = case.slot(plan[number], fc=fast.get(number, 0),
                         comment="crossing-zero" if fast.get(number, 0) & CROSSING_ZERO else "")
        for edit in edits.get(number, ()):
            edit(slot)
    case.finish(plan[-1])
    case.run()
    return case


# tests

@test
def pileup_known():
    case = Case("pileup_known", 301)
    rng = case.rng
    quiet, fallback = 48, 0x1234
    min_count = 2 if geo.CURRENT is geo.REDUCED else 20
    values = pileup_settings(rng, quiet, min_count, fallback, unit_factors=True)
    values[regs.JET_SEED] = 60
    case.start(values)
    case.skew = helpers().spread_skews(rng)

    # uniform background, then 0 to 20 isolated hot super-towers on top of it
    low, high = geo.HALO // 2, geo.HALO // 2 + geo.CORE // 2
    backgrounds = [(1, 0), (2, 1), (3, 2), (5, 3), (6, 4), (7, 2), (4, 4), (3, 0), (0, 1),
                   (8, 3)]
    plan, meant = [], []
    for number in range(40):
        em, had = backgrounds[number % len(backgrounds)]
        raw = background(traffic.empty(), em, had)
        tower = layer_et(em, 1023)[0] + layer_et(had, 1023)[0]
        count = min(number % 21, 4 if geo.CURRENT is geo.REDUCED else 20)
        span = (0, geo.ROWS // 2) if number % 2 else (low, high)
        cells = spaced_cells(rng, count, span, span)
        hot = 0
        for i, j in cells:
            level = int(rng.integers(12, 60))
            fill_super(raw, i, j, level, int(rng.integers(0, 20)))
            hot += 1
        super_sum = 4 * tower
        quiet_count = geo.GROUPS - hot
        if quiet_count < min_count:
            raise ModelError(f"pileup_known: crossing {number} falls back")
        reciprocal = (9 * 65536 + quiet_count // 2) // quiet_count
        pileup = (quiet_count * super_sum * reciprocal + 32768) >> 16
        meant.append((pileup, quiet_count, 0))
        plan.append(raw)
        case.notes.append(f"crossing {number}: tower ET {tower}, {hot} hot super-towers, "
                          f"P {pileup}, Nq {quiet_count}")
    run_case(case, len(plan), plan, fast={0: CROSSING_ZERO})

    # hand-worked P and Nq, and the jets from the same sums
    for number, crossing in enumerate(case.model.crossings[:len(plan)]):
        expected = Expected(plan[number], values)
        if expected.busy(quiet) != geo.GROUPS - meant[number][1]:
            raise ModelError(f"pileup_known: crossing {number} has hot super-towers below the "
                             "quiet threshold")
        check_word24(case.name, number, crossing, meant[number])
        check_jets(case.name, number, crossing,
                   expected.jets(values[regs.JET_SEED], meant[number][0])[0])
    return case


@test
def pileup_min_count():
    case = Case("pileup_min_count", 302)
    rng = case.rng
    groups = geo.GROUPS
    quiet = 30
    min_count = groups * 2 // 3
    fallback = 0x00A5
    values = pileup_settings(rng, quiet, min_count, fallback)
    case.start(values)
    case.skew = helpers().spread_skews(rng)
    plan, targets = [], []

    # Nq one below, at and one above MIN_COUNT, each twice
    for offset in (-1, 0, 1, 1, 0, -1):
        targets.append(min_count + offset)
        plan.append(graded(rng, values, quiet, groups - targets[-1], level=0.6))

    # a pile-up ramp: the quiet sums rise and the quiet count falls through MIN_COUNT and back
    steps = 60
    for step in range(steps):
        share = 1 - abs(step - steps / 2) / (steps / 2)
        target = int(round(min_count + 12 - 24 * share))
        targets.append(max(0, min(groups, target)))
        plan.append(graded(rng, values, quiet, groups - targets[-1], level=0.3 + 0.7 * share))
    run_case(case, len(plan), plan, fast={0: CROSSING_ZERO})

    below = at = above = 0
    for number, crossing in enumerate(case.model.crossings[:len(plan)]):
        expected = Expected(plan[number], values)
        pileup, count, flag = expected.estimate(quiet, min_count, fallback)
        if count != targets[number]:
            raise ModelError(f"pileup_min_count: crossing {number} has {count} quiet "
                             f"super-towers, the case means {targets[number]}")
        check_word24(case.name, number, crossing, (pileup, count, flag))
        below += count == min_count - 1
        at += count == min_count
        above += count == min_count + 1
    if min(below, at, above) < 2:
        raise ModelError("pileup_min_count: the ramp does not cross MIN_COUNT")
    case.notes.append(f"MIN_COUNT {min_count}, quiet threshold {quiet}, fallback {fallback}, "
                      f"{below}, {at} and {above} crossings with Nq one below, at and one "
                      f"above it")
    return case


def quiet_limit_values(rng, quiet, min_count=0, fallback=0x7FFF):
    values = pileup_settings(rng, quiet, min_count, fallback, unit_factors=True)
    values[regs.JET_SEED] = 60
    return values


def equal_super_codes(target):
    """Codes of the four towers of a super-tower whose ET sum is exactly target, at factor
    1023 in both layers."""
    table = {}
    for code in range(0xFF):
        table.setdefault(layer_et(code, 1023)[0], code)
    for first in sorted(table, reverse=True):
        for second in sorted(table, reverse=True):
            rest = target - first - second
            if rest < 0:
                continue
            for third in sorted(table, reverse=True):
                fourth = rest - third
                if fourth in table and fourth >= 0:
                    return [traffic.tower(table[first], table[second]),
                            traffic.tower(table[third], table[fourth]), 0, 0]
    raise ModelError(f"no tower codes give a super-tower sum of {target}")


def uniform_supers(target):
    raw = traffic.empty()
    codes = equal_super_codes(target)
    for i in range(geo.ROWS // 2):
        for j in range(geo.COLS // 2):
            raw[2 * i, 2 * j], raw[2 * i, 2 * j + 1] = codes[0], codes[1]
            raw[2 * i + 1, 2 * j], raw[2 * i + 1, 2 * j + 1] = codes[2], codes[3]
    return raw


@test
def pileup_all_quiet():
    case = Case("pileup_all_quiet", 303)
    rng = case.rng
    quiet = 0xFFF
    values = quiet_limit_values(rng, quiet, min_count=geo.GROUPS)
    case.start(values)
    case.skew = helpers().spread_skews(rng)

    # every sum one below the threshold gives the largest estimate, then random sums below it
    plan = [uniform_supers(quiet - 1), uniform_supers(quiet - 2)]
    for level in (0.002, 0.01, 0.05, 0.2, 0.5, 1.0):
        for _ in range(4):
            plan.append(graded(rng, values, quiet, 0, level=level))
    plan.append(uniform_supers(quiet - 1))
    plan.append(uniform_supers(0))
    run_case(case, len(plan), plan, fast={0: CROSSING_ZERO})

    for number, crossing in enumerate(case.model.crossings[:len(plan)]):
        expected = Expected(plan[number], values)
        pileup, count, flag = expected.estimate(quiet, geo.GROUPS, 0x7FFF)
        if count != geo.GROUPS or flag:
            raise ModelError(f"pileup_all_quiet: crossing {number} has {count} quiet "
                             "super-towers")
        check_word24(case.name, number, crossing, (pileup, count, flag))
    largest = Expected(plan[0], values).estimate(quiet, geo.GROUPS, 0)[0]
    case.notes.append(f"every super-tower quiet, MIN_COUNT {geo.GROUPS}, largest P {largest}")
    return case


@test
def pileup_none_quiet():
    case = Case("pileup_none_quiet", 304)
    rng = case.rng
    quiet, fallback = 40, 0xFFFF
    values = quiet_limit_values(rng, quiet, fallback=fallback)
    case.start(values)
    case.skew = helpers().spread_skews(rng)

    # every sum at the threshold or above, MIN_COUNT 0 acting as 1
    plan = [uniform_supers(quiet), uniform_supers(quiet + 1)]
    for _ in range(16):
        plan.append(graded(rng, values, quiet, geo.GROUPS))
    plan.append(uniform_supers(quiet))

    # a jet whose only saturated tower is a HAD layer in the halo, dropped below the fallback
    raw = uniform_supers(quiet)
    low = geo.HALO // 2
    column = 2 * low
    traffic.put(raw, 2 * low - 1, column, 0, traffic.SATURATED)
    traffic.put(raw, 2 * low, column, traffic.code(4032), traffic.code(4032))
    plan.append(raw)
    saturated = len(plan) - 1
    plan.append(uniform_supers(quiet - 1))
    run_case(case, len(plan), plan, fast={0: CROSSING_ZERO})

    for number, crossing in enumerate(case.model.crossings[:len(plan)]):
        expected = Expected(plan[number], values)
        pileup, count, flag = expected.estimate(quiet, 0, fallback)
        last = number == len(plan) - 1
        if (count, flag) != ((geo.GROUPS, 0) if last else (0, 1)):
            raise ModelError(f"pileup_none_quiet: crossing {number} has {count} quiet "
                             "super-towers")
        check_word24(case.name, number, crossing, (pileup, count, flag))
        if number == saturated:
            words, found = expected.jets(values[regs.JET_SEED], pileup)
            if not any(jet[3] for jet in found) or any(words):
                raise ModelError("pileup_none_quiet: the saturated jet is not found or not "
                                 "dropped")
            if crossing.words[0] >> 17 & 1:
                raise ModelError(f"pileup_none_quiet: crossing {number} keeps the saturated "
                                 "bit of the header status after its jet is dropped")
    case.notes.append(f"no super-tower quiet at threshold {quiet}, MIN_COUNT 0, then every "
                      f"sum one below it, crossing {saturated} with a saturated jet dropped")
    return case


@test
def pileup_bad_links():
    case = Case("pileup_bad_links", 305)
    rng = case.rng
    gen = helpers()
    half = geo.ROWS // 2
    quiet, min_count, fallback = 28, 4 if geo.CURRENT is geo.REDUCED else 60, 0x0321
    halo_pair = half - 1
    halo_links = [half * m + halo_pair for m in range(3)]
    values = pileup_settings(rng, quiet, min_count, fallback)
    values.update(link_mask_values(halo_links))
    case.start(values)
    case.skew = gen.spread_skews(rng)
    crc_link = half + half // 2
    down_link = 2 * half + 1
    mismatch_link = half + 2
    overlap = (half * 2 + half // 2, half // 2)

    # crossings 0 to 11 masked halo row pair, unmask committed at 12 (down from 13), a
    # crossing-zero at 20 aligns them, CRC errors on one link at 24 to 31 and on two links of
    # one row pair at 32 to 35, one link silent from 40 to 49 and aligned at 50, a crossing
    # mismatch on one link at 53 to 56
    total = 60
    fast = {0: CROSSING_ZERO, 12: RESYNC, 20: CROSSING_ZERO, 50: CROSSING_ZERO}
    edits = {number: [] for number in range(total)}
    meant = [dict() for _ in range(total)]
    for number in range(total):
        if number <= 12:
            meant[number].update({link: geo.STATUS_MASKED for link in halo_links})
        elif number < 20:
            meant[number].update({link: geo.STATUS_DOWN for link in halo_links})

    def unmask(slot):
        written = link_mask_values([])
        for phase, (address, value) in zip((1, 3), written.items()):
            case.apb_write(slot, phase, address, value, err=0)
        case.apb_write(slot, 5, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)

    edits[9].append(unmask)

    def crc(link):
        return lambda slot: setattr(case.frame(slot, link), "crcxor",
                                    int(rng.integers(1, 0x10000)))

    for number in range(24, 32):
        edits[number].append(crc(crc_link))
        meant[number][crc_link] = geo.STATUS_CRC
    for number in range(32, 36):
        for link in overlap:
            edits[number].append(crc(link))
            meant[number][link] = geo.STATUS_CRC
    for number in range(40, 50):
        edits[number].append(lambda slot: case.drop(slot, down_link))
        meant[number][down_link] = geo.STATUS_DOWN

    def mismatch(slot):
        frame = case.frame(slot, mismatch_link)
        frame.bcid ^= 0x40

    for number in range(53, 57):
        edits[number].append(mismatch)
        meant[number][mismatch_link] = geo.STATUS_BCID

    plan = []
    for number in range(total):
        busy = int(rng.integers(0, geo.GROUPS // 3))
        raw = graded(rng, values, quiet, busy, level=float(rng.uniform(0.3, 1.0)))

        # showers and a jet now and then over the pile-up
        for _ in range(int(rng.integers(0, 4))):
            traffic.shower(rng, raw, int(rng.integers(0, geo.ROWS)), int(rng.integers(0, geo.COLS)),
                           float(np.exp(rng.uniform(np.log(10), np.log(600)))), (0, 1))
        if rng.random() < 0.3:
            traffic.jet(rng, raw, int(rng.integers(0, geo.ROWS - 3)),
                        int(rng.integers(0, geo.COLS - 3)), int(rng.integers(2, 5)),
                        float(rng.uniform(20, 200)))
        plan.append(raw)
    run_case(case, total, plan, fast=fast, edits=edits)

    # Nq as 144 minus the excluded super-towers minus the busy ones
    for number, crossing in enumerate(case.model.crossings[:total]):
        check_status(case.name, number, crossing, meant[number])
        dead = set(meant[number])
        expected = Expected(plan[number], values, dead)
        excluded = int(expected.excluded.sum())
        count = geo.GROUPS - excluded - expected.busy(quiet)
        pileup, quiet_count, flag = expected.estimate(quiet, min_count, fallback)
        if quiet_count != count:
            raise ModelError(f"pileup_bad_links: crossing {number} counts {quiet_count} quiet "
                             f"super-towers, {count} by subtraction")
        check_word24(case.name, number, crossing, (pileup, count, flag))
        case.notes.append(f"crossing {number}: links {sorted(dead) or 'none'} bad or masked, "
                          f"{excluded} super-towers excluded, Nq {count}, P {pileup}")
    return case


def window_jet(rng, raw, i, j, centre, ring):
    """A jet centred on super-tower (i, j): its four towers at ET centre, the towers of the
    eight neighbours at random ET up to ring."""
    for row in range(2 * i - 2, 2 * i + 4):
        for column in range(2 * j - 2, 2 * j + 4):
            traffic.put(raw, row, column, traffic.code(float(rng.uniform(0, ring))))
    fill_super(raw, i, j, traffic.code(centre))


@test
def pileup_jet_flag():
    case = Case("pileup_jet_flag", 306)
    rng = case.rng
    gen = helpers()
    half = geo.ROWS // 2
    quiet, min_count, fallback = 40, 20, 0x0400
    masked_pair, crc_pair = 3, 8
    masked_link = half * 1 + masked_pair
    crc_link = half * 2 + crc_pair
    values = pileup_settings(rng, quiet, min_count, fallback, unit_factors=True)
    values[regs.JET_SEED] = 48
    values.update(link_mask_values([masked_link]))
    case.start(values)
    case.skew = gen.spread_skews(rng)

    # jet centres in the rows beside each bad link, and one row pair past the window of each
    beside = (masked_pair - 1, masked_pair, masked_pair + 1, crc_pair - 1, crc_pair, crc_pair + 1)
    clear = (masked_pair + 2, crc_pair - 2)
    total = 48
    edits = {number: [] for number in range(total)}
    plan, meant = [], []
    for number in range(total):
        dead = {masked_link: geo.STATUS_MASKED}
        if number % 2:
            edits[number].append(lambda slot: setattr(case.frame(slot, crc_link), "crcxor",
                                                      0x8001))
            dead[crc_link] = geo.STATUS_CRC
        meant.append(dead)

        # quiet sums of about 32 give P near 290, and the jet windows are poorer or richer
        raw = traffic.empty()
        raw[:, :] = rng.integers(6, 10, raw.shape)
        columns = spaced_cells(rng, 3, (2, 10), (2, 10), gap=3)
        for index, (_, j) in enumerate(columns):
            i = (beside[(number + index) % len(beside)] if index != 1
                 else clear[number % len(clear)])
            window_jet(rng, raw, i, j, float(rng.uniform(15, 90)), float(rng.uniform(0, 12)))
        plan.append(raw)
    run_case(case, total, plan, edits=edits, fast={0: CROSSING_ZERO})

    # every kind of jet must occur beside each bad link and one row past it
    low, size = geo.HALO // 2, geo.CORE // 2
    tally = {}
    for number, crossing in enumerate(case.model.crossings[:total]):
        check_status(case.name, number, crossing, meant[number])
        expected = Expected(plan[number], values, meant[number])
        pileup, count, flag = expected.estimate(quiet, min_count, fallback)
        check_word24(case.name, number, crossing, (pileup, count, flag))
        words, found = expected.jets(values[regs.JET_SEED], pileup)
        check_jets(case.name, number, crossing, words)
        for _, position, window, _, excluded in sorted(found)[:8]:
            row = position // size + low
            if abs(row - masked_pair) <= 1:
                place = "beside the masked link"
            elif abs(row - crc_pair) <= 1 and crc_link in meant[number]:
                place = "beside the CRC error"
            elif row in clear:
                place = "one row past a bad link"
            else:
                continue
            result = ("kept, flagged" if excluded else "kept, clear") if window > pileup \
                else "dropped"
            tally[place, result] = tally.get((place, result), 0) + 1
    needed = [("beside the masked link", "kept, flagged"),
              ("beside the masked link", "dropped"),
              ("beside the CRC error", "kept, flagged"), ("beside the CRC error", "dropped"),
              ("one row past a bad link", "kept, clear")]
    missing = [f"{result} {place}" for place, result in needed if (place, result)
               not in tally]
    if missing or any(result == "kept, clear" for place, result in tally
                      if place != "one row past a bad link") or (
            "one row past a bad link", "kept, flagged") in tally:
        raise ModelError(f"pileup_jet_flag: jets {tally} miss {missing}")
    case.notes.append("jets " + ", ".join(f"{result} {place}: {count}"
                                         for (place, result), count in sorted(tally.items())))
    return case
