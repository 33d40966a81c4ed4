import numpy as np

from . import geometry as geo
from . import physics
from . import regs
from . import traffic
from .case import Case
from .chip import ModelError

TRIGGER_TESTS = {}


def test(function):
    TRIGGER_TESTS[function.__name__] = function
    return function


# class thresholds of the menu, T_c = 50c
CLASS_STEP = 50
QUIET_BOUND = 40
SMALL_EM = 35

# Two fired templates of one plane never assign into one region, so the priority order is only
# seen where another of the six templates fires and assigns elsewhere. A pattern covers rows
# ηa - 1 to ηa + 2 and columns φa to φa + 2 of the region with top-left tower (ηa, φa), with E
# the class of the winning plane, L that of a lower plane and . class 0. The key is the plane of
# the decoy, its priority position and the position that assigns into the region.
DECOYS = {
    ("same", 1, 3): ("E..", "...", "E..", "..."),
    ("same", 1, 5): ("E..", "..E", ".E.", "..."),
    ("same", 1, 6): ("E..", "...", ".E.", "..."),
    ("same", 4, 3): (".E.", "...", "E..", "..."),
    ("same", 4, 6): (".E.", "...", ".E.", "..."),
    ("same", 6, 1): (".E.", "E..", "..E", ".E."),
    ("same", 6, 2): ("...", "E..", "..E", ".E."),
    ("lower", 1, 3): ("L..", "...", "E..", "..."),
    ("lower", 1, 5): ("L..", "..E", ".E.", "..."),
    ("lower", 1, 6): ("L..", "...", ".E.", "..."),
    ("lower", 4, 3): (".L.", "...", "E..", "..."),
    ("lower", 4, 6): (".L.", "...", ".E.", "..."),
    ("lower", 6, 1): (".E.", "E..", "..L", ".L."),
    ("lower", 6, 2): ("...", "E..", "..L", ".L."),
}


def winning_class():
    return geo.PLANES


def lower_class():
    return geo.PLANES // 2


def priority_settings():
    """Codes up to PLANES in electron mode with T_c = 50c, so a saturated EM layer is coded to
    PLANES. The quiet codes above them are never reached."""
    values = {}
    for code in range(1, 7):
        values[regs.class_cfg(code)] = int(code <= geo.PLANES) << 16 | CLASS_STEP * code
    values[regs.QUIET_BOUND] = QUIET_BOUND
    return values


def template_origin(region_row, region_col, position):
    """Top-left inner tower (η0, φ0) of the template at a priority position of a region."""
    row, column, _ = physics.PRIORITY[position - 1]
    return (geo.HALO + 2 * region_row - 1 + row, geo.HALO + 2 * region_col + column)


def inner_towers(origin):
    return [(origin[0] + a, origin[1] + b) for a in (0, 1) for b in (0, 1)]


def electron_energy(rng, code):
    """Linear EM energy whose ET falls in the band of an electron code."""
    low = CLASS_STEP * code + 10
    high = CLASS_STEP * (code + 1) - 10 if code < geo.PLANES else 2000
    return float(rng.uniform(low, high))


def place(rng, raw, pattern, top, left, saturated):
    """Write a decoy pattern for the region with top-left tower (top, left)."""
    classes = {"E": winning_class(), "L": lower_class()}
    for row_offset, text in enumerate(pattern):
        for column_offset, symbol in enumerate(text):
            row, column = top - 1 + row_offset, left + column_offset
            if (row, column) == saturated:
                raw[row, column] = traffic.tower(traffic.SATURATED)
            elif symbol == ".":
                raw[row, column] = traffic.tower(int(rng.integers(0, SMALL_EM + 1)))
            else:
                raw[row, column] = traffic.tower(traffic.code(electron_energy(rng,
                                                                              classes[symbol])))


def priority_cases():
    """Every decoy pattern at inner and edge regions, with a saturated tower in the winning
    template or in the decoy."""
    half = geo.CORE // 2
    cases = []
    for number, ((kind, decoy, winner), pattern) in enumerate(DECOYS.items()):
        # the decoy assigns upwards from positions 1 and 4, downwards from 6
        edge = 0 if decoy in (1, 4) else half - 1
        inner = 1 + number % (half - 2) if half > 2 else edge
        places = [inner, edge] if inner != edge else [edge]
        for region_row in places:
            region_col = (number + 3 * region_row) % half
            for sat_in in ("winner", "decoy") if kind == "same" else ("winner",):
                cases.append((kind, decoy, winner, pattern, region_row, region_col, sat_in))
    return cases


def saturated_tower(rng, pattern, top, left, decoy_towers, winner_towers, sat_in):
    """One tower of the winning class inside one of the two templates and outside the other."""
    mine, other = (winner_towers, decoy_towers) if sat_in == "winner" else (decoy_towers,
                                                                            winner_towers)
    choices = [tower for tower in mine if tower not in other
               and pattern[tower[0] - top + 1][tower[1] - left] == "E"]
    if not choices:
        raise ModelError(f"pattern {pattern} has no tower to saturate in the {sat_in} template")
    return choices[int(rng.integers(len(choices)))]


def region_index(region_row, region_col):
    return (geo.CORE // 2) * region_row + region_col


def describe(position, origin):
    return f"position {position} T({origin[0]}, {origin[1]})"


def where(tower):
    core = range(geo.HALO, geo.ROWS - geo.HALO)
    dropped = tower[0] not in core or tower[1] not in core
    return f"({tower[0]}, {tower[1]})" + (" in the halo" if dropped else "")


def check_case(crossing, plan):
    """The model's own account of one directed crossing, checked against its intent."""
    kind, decoy, winner, pattern, region_row, region_col, sat_in, saturated = plan
    result = crossing.physics
    towers = result.towers
    region = region_index(region_row, region_col)
    winning_plane = geo.PLANES - 1
    decoy_plane = winning_plane if kind == "same" else lower_class() - 1
    assigning, firing = physics.priority_positions(towers, crossing.settings)
    code = int(result.region_code.flat[region])
    cluster = int(result.cluster_et.flat[region])
    flag = bool(result.cluster_sat.flat[region])

    decoy_origin = template_origin(region_row, region_col, decoy)
    winner_origin = template_origin(region_row, region_col, winner)
    decoy_sum = int(sum(towers.eg_et[tower] for tower in inner_towers(decoy_origin)))
    winner_sum = int(sum(towers.eg_et[tower] for tower in inner_towers(winner_origin)))
    winner_sat = bool(any(towers.eg_sat[tower] for tower in inner_towers(winner_origin)))
    decoy_sat = bool(any(towers.eg_sat[tower] for tower in inner_towers(decoy_origin)))
    decoy_assigned = decoy_origin if towers.tower_class[decoy_origin] == decoy_plane + 1 else (
        decoy_origin[0] + 1, decoy_origin[1])

    wanted = {
        "region code": (code, winning_class()),
        "assigning positions": (int(assigning[winning_plane].flat[region]), 1 << (winner - 1)),
        "decoy fired": (bool(firing[decoy_plane].flat[region] >> (decoy - 1) & 1), True),
        "decoy assigns here": (bool(assigning[decoy_plane].flat[region] >> (decoy - 1) & 1),
                               False),
        "cluster ET": (cluster, winner_sum),
        "sums differ": (winner_sum != decoy_sum, True),
        "saturation": (flag, winner_sat),
        "saturation differs": (winner_sat != decoy_sat, True),
    }
    for name, (seen, expected) in wanted.items():
        if seen != expected:
            raise ModelError(f"eg_priority block {crossing.block}: {name} is {seen}, the "
                             f"pattern {pattern} at region {region} was meant to give {expected}")
    return (f"block {crossing.block}: region {region}, {describe(decoy, decoy_origin)} fires "
            f"in plane {decoy_plane + 1} and assigns to {where(decoy_assigned)}, "
            f"{describe(winner, winner_origin)} assigns into the region in plane "
            f"{winning_plane + 1}, cluster ET {cluster} against {decoy_sum} of the decoy, "
            f"saturated tower {where(saturated)} in the {sat_in}, flag {int(flag)}")


@test
def eg_priority():
    case = Case("eg_priority", 77)
    rng = case.rng
    case.start(priority_settings())
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    case.slot(traffic.empty(), fc=1, comment="crossing-zero")

    plans = {}
    for kind, decoy, winner, pattern, region_row, region_col, sat_in in priority_cases():
        raw = traffic.empty()
        top, left = geo.HALO + 2 * region_row, geo.HALO + 2 * region_col
        decoy_towers = inner_towers(template_origin(region_row, region_col, decoy))
        winner_towers = inner_towers(template_origin(region_row, region_col, winner))
        saturated = saturated_tower(rng, pattern, top, left, decoy_towers, winner_towers, sat_in)
        place(rng, raw, pattern, top, left, saturated)
        case.slot(raw, comment=f"{kind} plane decoy at {decoy}, winner {winner}")
        plans[len(case.stim.blocks()) - 1] = (kind, decoy, winner, pattern, region_row,
                                              region_col, sat_in, saturated)
    case.finish(traffic.empty())

    model = case.run()
    for crossing in model.crossings:
        if crossing.block in plans:
            case.notes.append(check_case(crossing, plans[crossing.block]))
    return case


# e/gamma traffic

# electron-mode codes of the menu of gen.menu_settings and their EM ET bands
MENU_BANDS = {1: (6, 14), 2: (14, 30), 4: (30, 90), 5: (90, 250), 6: (250, 900)}


def eg_deposit(rng, raw, row, column):
    """A shower in the band of an enabled plane's class, with a share in one neighbour, and
    sometimes a spoiler: hadronic energy, a hot ring tower or a second core of the same class."""
    from . import gen

    classes = [code for code in MENU_BANDS if code <= geo.PLANES]
    code = classes[int(rng.integers(len(classes)))]
    low, high = MENU_BANDS[code]
    energy = float(rng.uniform(low * 1.15 + 1, high * 0.95))
    draw = rng.random()
    had_share = float(rng.uniform(0.3, 2.0)) if draw < 0.1 else 0.0
    partner = gen.PARTNERS[int(rng.integers(len(gen.PARTNERS)))]
    traffic.shower(rng, raw, row, column, energy, partner, had_share=had_share)
    if 0.1 <= draw < 0.2:
        dr, dc = [(-1, -1), (-1, 2), (2, -1), (2, 2), (-1, 0), (0, 2)][int(rng.integers(6))]
        traffic.put(raw, row + dr, column + dc, traffic.code(energy * rng.uniform(0.5, 1.5)))
    elif 0.2 <= draw < 0.25:
        traffic.put(raw, row + 1, column + 1, traffic.code(energy))
    elif 0.25 <= draw < 0.28:
        traffic.put(raw, row, column, traffic.SATURATED)
    return code


def eg_crossing(rng, number):
    """Quiet noise, e/gamma showers on core towers in turn and at random, edge and halo
    showers, and a jet now and then."""
    raw = traffic.empty()
    traffic.noise(rng, raw, float(rng.choice([0.0, 0.05, 0.2, 0.5])), top=2)
    position = number % (geo.CORE * geo.CORE)
    eg_deposit(rng, raw, geo.HALO + position // geo.CORE, geo.HALO + position % geo.CORE)
    first, last = geo.HALO - 1, geo.ROWS - geo.HALO + 1
    extra = int(rng.poisson(max(geo.REGIONS // 8, 0.3)))
    for _ in range(extra):
        eg_deposit(rng, raw, int(rng.integers(first, last)), int(rng.integers(first, last)))
    if rng.random() < 0.1:
        traffic.jet(rng, raw, int(rng.integers(0, geo.ROWS - 3)),
                    int(rng.integers(0, geo.COLS - 3)), int(rng.integers(2, 5)),
                    float(rng.uniform(20, 300)))
    return raw


@test
def physics_eg():
    from . import gen

    case = Case("physics_eg", 23)
    rng = case.rng
    case.start(gen.menu_settings(rng))
    case.skew = gen.spread_skews(rng)
    case.notes.append("link skews " + " ".join(str(int(skew)) for skew in case.skew))
    for number in range(2000):
        case.slot(eg_crossing(rng, number), fc=1 if number == 0 else 0)
    case.finish(eg_crossing(rng, 2000))

    model = case.run()
    planes = np.zeros(geo.PLANES, dtype=np.int64)
    for crossing in model.crossings:
        planes += crossing.physics.region_eflag.reshape(geo.PLANES, -1).sum(axis=1)
    with_candidate = sum(int(crossing.physics.region_eflag.any()) for crossing in model.crossings)
    case.notes.append(f"{with_candidate} of {len(model.crossings)} crossings with a candidate, "
                      "E-flags per plane " + " ".join(str(int(count)) for count in planes))
    return case
