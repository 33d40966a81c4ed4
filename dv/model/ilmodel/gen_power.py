import numpy as np

from . import geometry as geo
from . import traffic
from .case import Case

WARMUP_CROSSINGS = 10
WINDOW_CROSSINGS = 200
LOW_SHARE = 0.05
ACCEPT_MEAN_GAP = 40
ACCEPT_MIN_GAP = 3

# Deposits start at 10 in code energy, twice the quiet bound of the menu, so that the
# smallest row factor still leaves every placed tower non-quiet.
LOWEST_ENERGY = 10


def energy(rng, high=400.0):
    return float(np.exp(rng.uniform(np.log(LOWEST_ENERGY), np.log(high))))


def accept_slots(rng, count):
    slots = set()
    number = int(rng.integers(ACCEPT_MIN_GAP, ACCEPT_MEAN_GAP))
    while number < count:
        slots.add(number)
        number += int(rng.integers(ACCEPT_MIN_GAP, 2 * ACCEPT_MEAN_GAP - ACCEPT_MIN_GAP + 1))
    return slots


def low_crossing(rng):
    """Exactly 5% of the towers non-quiet, in showers, a jet now and then, and single hits."""
    raw = traffic.empty()
    wanted = round(LOW_SHARE * geo.ROWS * geo.COLS)

    # showers with a partner
    for _ in range(int(rng.integers(1, 4))):
        row, column = int(rng.integers(0, geo.ROWS)), int(rng.integers(0, geo.COLS))
        partner = [(0, 1), (1, 0), (1, 1), (0, -1)][int(rng.integers(4))]
        traffic.put(raw, row, column, traffic.code(energy(rng, 1500)))
        traffic.put(raw, row + partner[0], column + partner[1], traffic.code(energy(rng, 200)))

    # a small jet in one crossing of three
    if rng.random() < 1 / 3:
        size = int(rng.integers(2, 4))
        row, column = int(rng.integers(0, geo.ROWS - size)), int(rng.integers(0, geo.COLS - size))
        for dr in range(size):
            for dc in range(size):
                traffic.put(raw, row + dr, column + dc, traffic.code(energy(rng, 150)),
                            traffic.code(energy(rng, 150)))

    # single hits up to the share, extra towers of a large cluster taken back
    placed = np.argwhere(raw != 0)
    if len(placed) > wanted:
        for row, column in placed[rng.permutation(len(placed))[:len(placed) - wanted]]:
            raw[row, column] = 0
    empty = np.argwhere(raw == 0)
    for row, column in empty[rng.permutation(len(empty))[:wanted - np.count_nonzero(raw)]]:
        raw[row, column] = traffic.tower(traffic.code(energy(rng, 60)),
                                         traffic.code(energy(rng, 60)) * (rng.random() < 0.3))
    return raw


def full_crossing(rng):
    """Every tower non-quiet, EM and HAD drawn independently."""
    em = geo.code_for_energy(np.exp(rng.uniform(np.log(LOWEST_ENERGY), np.log(600),
                                                (geo.ROWS, geo.COLS))))
    had = geo.code_for_energy(np.exp(rng.uniform(np.log(LOWEST_ENERGY), np.log(600),
                                                 (geo.ROWS, geo.COLS))))
    return (had << 8 | em).astype(np.uint32)


def power_case(name, seed, crossing, settings):
    case = Case(name, seed)
    case.start(settings(case.rng))
    case.skew = case.rng.permutation(np.arange(geo.LINKS) % (geo.MAX_SKEW + 1))
    count = WARMUP_CROSSINGS + WINDOW_CROSSINGS + geo.OUTPUT_SLOTS
    accepts = accept_slots(case.rng, count)
    case.notes.append(f"power window: crossings {WARMUP_CROSSINGS} to "
                      f"{WARMUP_CROSSINGS + WINDOW_CROSSINGS - 1}")
    case.notes.append("accepts at crossings " + " ".join(str(number) for number in sorted(accepts)))
    for number in range(count):
        fc = (1 if number == 0 else 0) | (4 if number in accepts else 0)
        case.slot(crossing(case.rng), fc=fc)
    case.finish(crossing(case.rng))
    return case


def power_tests(settings):
    """Tests of the power run, with the running menu of the caller."""

    def power_low():
        return power_case("power_low", 505, low_crossing, settings)

    def power_full():
        return power_case("power_full", 100, full_crossing, settings)

    return {"power_low": power_low, "power_full": power_full}
