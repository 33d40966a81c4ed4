import numpy as np

from . import geometry as geo
from . import monitor as mon
from . import physics
from . import regs
from . import traffic
from .case import Case
from .chip import ModelError

PILEUP_PHYSICS_TESTS = {}

# EM energy added to every tower, and the crossing from which the second level applies
LEVELS = (1, 3)
LEVEL_CHANGE = 1000


def test(function):
    PILEUP_PHYSICS_TESTS[function.__name__] = function
    return function


def pileup_settings(enable=True, quiet=28, min_count=100, fallback=160):
    return {regs.PILEUP_CTRL: quiet << 16 | min_count << 8 | int(enable),
            regs.PILEUP_FALLBACK: fallback}


def add_background(raw, energy):
    """Adds the energy to the EM layer of every tower, leaving saturated EM codes alone."""
    em = (raw & 0xFF).astype(np.int64)
    raised = geo.code_for_energy(geo.ENERGY[em] + energy)
    em = np.where(em == traffic.SATURATED, em, raised)
    raw[:, :] = (raw & 0xFF00) | em.astype(np.uint32)
    return raw


def spoil_links(rng, case, slot, chance):
    """A CRC error or a wrong crossing number on a few links of the crossing."""
    spoiled = []
    for link in range(geo.LINKS):
        draw = rng.random()
        if draw < chance:
            case.frame(slot, link).crcxor = int(rng.integers(1, 0x10000))
            spoiled.append(link)
        elif draw < 2 * chance:
            frame = case.frame(slot, link)
            frame.bcid = frame.bcid ^ 1 << int(rng.integers(0, 12))
            spoiled.append(link)
    return spoiled


def summary(model):
    """Notes on how the estimate and the jets came out over the crossings."""
    fallback = excluded = dropped = flagged = kept = 0
    counts = []
    estimates = []
    for crossing in model.crossings:
        result = crossing.physics
        estimate = result.pileup
        counts.append(estimate.quiet_count)
        estimates.append(estimate.estimate)
        fallback += estimate.fallback
        excluded += int(estimate.excluded.any())
        dropped += len(result.jets) - len(result.jet_objects)
        kept += len(result.jet_objects)
        flagged += sum(int(jet[3]) for jet in result.jet_objects)
    counts = np.array(counts)
    estimates = np.array(estimates)
    return [f"pile-up: Nq {counts.min()} to {counts.max()} ({np.unique(counts).size} values), "
            f"P {estimates.min()} to "
            f"{estimates.max()}, {fallback} crossings on the fallback, {excluded} with an "
            f"excluded super-tower",
            f"jets: {kept} reported, {flagged} of them with the excluded flag, {dropped} dropped "
            f"at or below P"]


@test
def physics_pileup():
    from . import gen

    case = Case("physics_pileup", 24)
    rng = case.rng
    settings = gen.menu_settings(rng)
    settings.update(pileup_settings())
    # a lower seed than the menu's lets soft jets of the background through to be dropped
    settings[regs.JET_SEED] = 20
    settings[regs.link_mask(1)] = 1 << (35 - 32)
    case.start(settings)
    case.skew = gen.spread_skews(rng)
    case.notes.append("link skews " + " ".join(str(int(skew)) for skew in case.skew))
    case.notes.append(f"background EM energy {LEVELS[0]} per tower up to crossing "
                      f"{LEVEL_CHANGE - 1}, {LEVELS[1]} from there, link 35 masked, jet seed 20, "
                      f"PILEUP_CTRL {settings[regs.PILEUP_CTRL]:08x}, PILEUP_FALLBACK "
                      f"{settings[regs.PILEUP_FALLBACK]}")

    for number in range(2000):
        raw = gen.physics_crossing(rng, number)
        add_background(raw, LEVELS[number >= LEVEL_CHANGE])
        slot = case.slot(raw, fc=1 if number == 0 else 0)
        if number:
            spoil_links(rng, case, slot, 0.002)
    raw = add_background(gen.physics_crossing(rng, 2000), LEVELS[1])
    case.finish(raw)

    model = case.run()
    case.notes.extend(summary(model))
    return case


# the reduced estimator test

SMALL_QUIET = 16
SMALL_MIN_COUNT = 4
SMALL_FALLBACKS = (200, 0xFFFF)
SMALL_CROSSINGS = 460
SMALL_RETUNE = 401


def spread(supers):
    """Raw EM codes whose energies add up to the given super-tower sums, at most 31 a tower so
    that the energy is the code and, with the reset row factors, the tower ET."""
    raw = traffic.empty()
    for (i, j), total in np.ndenumerate(supers):
        for index, (row, column) in enumerate(((0, 0), (0, 1), (1, 0), (1, 1))):
            part = total // 4 + (index < total % 4)
            raw[2 * i + row, 2 * j + column] = traffic.tower(part)
    return raw


def saturated_grid(rng):
    """Busy super-towers, 8184 in the centre and a saturated EM code on halo tower (5, 5), so
    that only the jet word can carry a saturated bit."""
    busy = rng.permutation([0, 1, 2, 3, 5, 6, 7])[:5]
    supers = rng.integers(0, SMALL_QUIET, (3, 3))
    supers.flat[busy] = rng.integers(SMALL_QUIET, 25, busy.size)
    supers[1, 1] = supers[2, 2] = 0
    raw = spread(supers)
    raw[2:4, 2:4] = 0xE0
    raw[5, 5] = traffic.SATURATED
    return raw


def link_of(row, column):
    return geo.ROWS // 2 * (column % 3) + row // 2


def em_et(code):
    """EM tower ET with the reset row factor 1023."""
    if code == 0xFF:
        return 4095
    exponent, mantissa = code >> 5, code & 0x1F
    energy = mantissa if exponent == 0 else (32 + mantissa) << (exponent - 1)
    return (energy * 1023 + 512) >> 10


def expected_small(raw, bad, seed, fallback_value):
    """P, Nq, the fallback flag and the jet object, worked out apart from the model."""
    from fractions import Fraction

    half = geo.ROWS // 2
    supers = np.zeros((half, half), dtype=np.int64)
    excluded = np.zeros((half, half), dtype=bool)
    saturated = False
    for row in range(geo.ROWS):
        for column in range(geo.COLS):
            if link_of(row, column) in bad:
                excluded[row // 2, column // 2] = True
            else:
                supers[row // 2, column // 2] += em_et(int(raw[row, column]) & 0xFF)
                saturated |= int(raw[row, column]) & 0xFF == 0xFF
    quiet = ~excluded & (supers < SMALL_QUIET)
    count, total = int(quiet.sum()), int(supers[quiet].sum())
    fallback = count < max(SMALL_MIN_COUNT, 1)
    if fallback:
        estimate = fallback_value
    else:
        reciprocal = int(Fraction(9 * 65536, count) + Fraction(1, 2))
        estimate = int(Fraction(total * reciprocal, 65536) + Fraction(1, 2))

    centre = supers[1, 1]
    jets = []
    if (centre >= seed and all(centre > supers[i, j] for i, j in ((0, 0), (0, 1), (0, 2), (1, 0)))
            and all(centre >= supers[i, j] for i, j in ((1, 2), (2, 0), (2, 1), (2, 2)))
            and supers.sum() > estimate):
        jets = [(0, int(supers.sum()) - estimate, saturated, bool(excluded.any()))]
    return estimate, count, fallback, jets


def small_crossing(rng, kind):
    """Raw towers and bad links of one crossing of the given kind."""
    supers = rng.integers(0, SMALL_QUIET, (3, 3))
    bad = []
    if kind == "jet":
        supers[1, 1] = rng.integers(40, 125)
    elif kind == "edge":
        supers = rng.choice([SMALL_QUIET - 1, SMALL_QUIET], (3, 3))
    elif kind == "busy":
        busy = rng.permutation(9)[:int(rng.integers(6, 10))]
        supers.flat[busy] = rng.integers(SMALL_QUIET, 25, busy.size)
        supers[1, 1] = rng.integers(32, 49)
    elif kind == "none":
        supers = rng.integers(SMALL_QUIET, 125, (3, 3))
    elif kind == "bad":
        supers[1, 1] = rng.integers(40, 125)
        bad = [int(rng.integers(geo.LINKS))]
    elif kind == "saturated":
        return saturated_grid(rng), bad
    elif kind == "random":
        supers = np.where(rng.random((3, 3)) < 0.3, rng.integers(SMALL_QUIET, 125, (3, 3)),
                          supers)
        if rng.random() < 0.15:
            bad = [int(rng.integers(geo.LINKS))]
    return spread(supers), bad


SMALL_KINDS = ("quiet", "jet", "edge", "busy", "none", "bad", "saturated", "random")
INJECTED_LINK = 4


def inject(raw, pattern):
    """The grid with the towers of the injected link taken from the pattern grid."""
    rows, columns = np.indices(raw.shape)
    return np.where(link_of(rows, columns) == INJECTED_LINK, pattern, raw)


@test
def pileup_small():
    case = Case("pileup_small", 25)
    rng = case.rng
    settings = pileup_settings(quiet=SMALL_QUIET, min_count=SMALL_MIN_COUNT,
                               fallback=SMALL_FALLBACKS[0])
    case.start(settings)
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    seed = regs.SHADOW[regs.JET_SEED][1]

    # link 4 replaced by a pattern on test-pulse crossings, one of them while it is down
    pattern = spread(rng.integers(0, 2 * SMALL_QUIET, (3, 3)))
    words = geo.pack_links(pattern)
    for word in range(8):
        case.stim.write(mon.pattern(word, INJECTED_LINK), int(words[INJECTED_LINK, word]))
    case.stim.write(mon.inject_select(0), 1 << INJECTED_LINK)
    case.stim.write(mon.INJECT_CTRL, mon.INJECT_ENABLE)
    pulses = set(range(7, SMALL_CROSSINGS, 10))
    case.notes.append(f"link {INJECTED_LINK} injected on the test pulses of crossings 7, 17, 27 "
                      "and so on, and down from crossing 45 to 49")
    case.notes.append(f"PILEUP_FALLBACK {SMALL_FALLBACKS[0]}, then {SMALL_FALLBACKS[1]} from the "
                      f"resync in crossing {SMALL_RETUNE + 2}")

    plan = []
    for number in range(SMALL_CROSSINGS):
        directed = number < 160 or number > SMALL_RETUNE + 2
        kind = SMALL_KINDS[number % len(SMALL_KINDS)] if directed else "random"
        plan.append((kind, *small_crossing(rng, kind if number else "quiet")))

    # a down link every 50 crossings, aligned again at the crossing-zero five crossings later
    zeros = {0} | {number + 5 for number in range(45, SMALL_CROSSINGS - 5, 50)}
    down = {}
    for first in range(45, SMALL_CROSSINGS - 5, 50):
        link = INJECTED_LINK if first == 45 else int(rng.integers(geo.LINKS))
        for number in range(first, first + 5):
            down[number] = link

    for number, (kind, raw, bad) in enumerate(plan):
        fc = int(number in zeros) | mon.TEST_PULSE * (number in pulses)
        slot = case.slot(raw, fc=fc | 2 * (number == SMALL_RETUNE + 2))
        for link in bad:
            if rng.random() < 0.5:
                case.frame(slot, link).crcxor = int(rng.integers(1, 0x10000))
            else:
                case.frame(slot, link).bcid ^= 1 << int(rng.integers(0, 12))
        if number in down:
            case.drop(slot, down[number])
        if number == SMALL_RETUNE:
            case.apb_write(slot, 1, regs.PILEUP_FALLBACK, SMALL_FALLBACKS[1], err=0)
            case.apb_write(slot, 3, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
    case.finish(spread(np.zeros((3, 3), dtype=np.int64)))

    model = case.run()
    dropped_saturated = 0
    for number, crossing in enumerate(model.crossings[:len(plan)]):
        kind, raw, bad = plan[number]
        lost = bad + ([down[number]] if number in down else [])
        if number in pulses:
            raw = inject(raw, pattern)
            lost = [link for link in lost if link != INJECTED_LINK]
        fallback_value = SMALL_FALLBACKS[number > SMALL_RETUNE + 2]
        estimate, count, fallback, jets = expected_small(raw, lost, seed, fallback_value)
        result = crossing.physics
        seen = (result.pileup.estimate, result.pileup.quiet_count, result.pileup.fallback)
        if seen != (estimate, count, fallback):
            raise ModelError(f"pileup_small crossing {number} ({kind}): the generator works out "
                             f"P, Nq, fallback {(estimate, count, fallback)}, the model gives "
                             f"{seen}")
        if result.jet_objects != jets:
            raise ModelError(f"pileup_small crossing {number} ({kind}): the generator works out "
                             f"the jets {jets}, the model gives {result.jet_objects}")

        # the saturated bit of the header follows the jet word that is sent
        if kind == "saturated":
            flagged = bool(crossing.words[0] >> 17 & 1)
            if flagged != bool(jets):
                raise ModelError(f"pileup_small crossing {number}: header status bit 1 is "
                                 f"{int(flagged)} with {len(jets)} jets sent")
            dropped_saturated += not jets
    case.notes.extend(summary(model))
    case.notes.append(f"{dropped_saturated} saturated jets dropped on the fallback")
    return case
