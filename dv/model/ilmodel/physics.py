from dataclasses import dataclass

import numpy as np

from . import geometry as geo
from .crc import crc16_words

EG_OBJECTS = 12
JET_OBJECTS = 8
SUM_LIMIT = (1 << 20) - 1
SIGNED_LOW, SIGNED_HIGH = -(1 << 19), (1 << 19) - 1

# pile-up estimate
WINDOW_SUPER_TOWERS = 9
RECIPROCAL_SHIFT = 16
EXCLUDING = (geo.STATUS_CRC, geo.STATUS_BCID, geo.STATUS_DOWN, geo.STATUS_MASKED)


def _placement():
    # template placement, η0 from HALO - 1 and φ0 from HALO, and the core bounds
    global TEMPLATE_ROW0, TEMPLATE_COL0, TEMPLATE_ROWS, TEMPLATE_COLS, LOW, HIGH
    TEMPLATE_ROW0 = geo.HALO - 1
    TEMPLATE_COL0 = geo.HALO
    TEMPLATE_ROWS = geo.ROWS - geo.HALO - 1 - TEMPLATE_ROW0 + 1
    TEMPLATE_COLS = geo.COLS - geo.HALO - 1 - TEMPLATE_COL0 + 1
    LOW, HIGH = geo.HALO, geo.ROWS - geo.HALO


geo.follow(_placement)


@dataclass
class Towers:
    em: np.ndarray
    had: np.ndarray
    tower_class: np.ndarray
    eg_et: np.ndarray
    eg_sat: np.ndarray
    tower_et: np.ndarray
    tower_sat: np.ndarray


@dataclass
class Pileup:
    enabled: bool
    estimate: int
    quiet_count: int
    quiet_sum: int
    fallback: bool
    excluded: np.ndarray
    quiet: np.ndarray


@dataclass
class Physics:
    payload: list
    bad_any: bool
    flag_any: bool
    towers: Towers
    region_code: np.ndarray
    region_eflag: np.ndarray
    cluster_et: np.ndarray
    cluster_sat: np.ndarray
    jets: list
    sums: tuple
    eg_objects: list
    pileup: Pileup = None
    jet_objects: list = None


def classify(em, had, settings):
    band = (em[..., None] >= settings.band_edge).sum(axis=-1)
    ratio_pass = had * 256 <= em * settings.ratio_cut[band]

    electron = np.zeros(em.shape, dtype=np.int64)
    for code in range(1, 7):
        if settings.class_electron[code - 1]:
            hit = ratio_pass & (em >= settings.class_threshold[code - 1])
            electron = np.where(hit, code, electron)

    total = em + had
    quiet = np.full(em.shape, 7, dtype=np.int64)
    for code in range(6, 0, -1):
        if not settings.class_electron[code - 1]:
            quiet = np.where(settings.class_threshold[code - 1] > total, code, quiet)

    return np.where(electron > 0, electron, np.where(total < settings.quiet_bound, 0, quiet))


def calibrate(raw, status, settings):
    raw = np.asarray(raw, dtype=np.int64)
    em_code = raw & 0xFF
    had_code = raw >> 8
    em_table, had_table = settings.layer_tables()
    rows = np.arange(geo.ROWS)[:, None]
    em = em_table[rows, em_code]
    had = had_table[rows, had_code]
    em_sat = em_code == 0xFF
    had_sat = had_code == 0xFF
    tower_class = classify(em, had, settings)

    # link overrides, then the geometry mask
    link_status = np.asarray(status)[geo.TOWER_LINK]
    bad = (link_status == geo.STATUS_CRC) | (link_status == geo.STATUS_BCID) | (
        link_status == geo.STATUS_DOWN)
    masked = link_status == geo.STATUS_MASKED
    dead = bad | masked
    eg_et = np.where(dead, 0, em)
    eg_sat = em_sat & ~dead
    tower_et = np.where(dead, 0, em + had)
    tower_sat = (em_sat | had_sat) & ~dead
    tower_class = np.where(bad, 7, np.where(masked, 0, tower_class))

    geometry = settings.geom_mask[geo.GROUP]
    tower_class = np.where(geometry, 0, tower_class)
    eg_et = np.where(geometry, 0, eg_et)
    eg_sat = eg_sat & ~geometry
    return Towers(em, had, tower_class, eg_et, eg_sat, tower_et, tower_sat)


def _cell(plane_map, row, column):
    """Flags of template cell (row A..D as 0..3, column 0..3) for every template position."""
    top = TEMPLATE_ROW0 - 1 + row
    left = TEMPLATE_COL0 - 1 + column
    return plane_map[:, top:top + TEMPLATE_ROWS, left:left + TEMPLATE_COLS]


def plane_thresholds(settings):
    if settings.selfcheck:
        thresholds = np.full(geo.PLANES, settings.selfcheck_threshold, dtype=np.int64)
        enabled = np.ones(geo.PLANES, dtype=bool)
    else:
        thresholds = np.arange(1, geo.PLANES + 1, dtype=np.int64)
        enabled = settings.plane_enable.copy()
    return thresholds, enabled


def templates(tower_class, thresholds, enabled):
    """Fired templates and their B1 and C1 assignments, one flag per plane and position."""
    quiet = tower_class[None, :, :] < thresholds[:, None, None]
    electron = tower_class[None, :, :] == thresholds[:, None, None]

    def q(name):
        return _cell(quiet, "ABCD".index(name[0]), int(name[1]))

    def e(name):
        return _cell(electron, "ABCD".index(name[0]), int(name[1]))

    eb1, eb2, ec1, ec2 = e("B1"), e("B2"), e("C1"), e("C2")
    nb1, nb2, nc1, nc2 = ~eb1, ~eb2, ~ec1, ~ec2

    c1 = (q("A0") & q("A1") & q("B0") | nb1 & q("A1") & q("B0") | nb1 & q("A1") & nc1
          | nb1 & q("B0") & nb2 | nb1 & nb2 & nc1)
    c2 = (q("D0") & q("D1") & q("C0") | nc1 & q("D1") & q("C0") | nc1 & q("D1") & nb1
          | nc1 & q("C0") & nc2 | nc1 & nc2 & nb1)
    c3 = (q("D3") & q("D2") & q("C3") | nc2 & q("D2") & q("C3") | nc2 & q("D2") & nb2
          | nc2 & q("C3") & nc1 | nc2 & nc1 & nb2)
    c4 = (q("A3") & q("A2") & q("B3") | nb2 & q("A2") & q("B3") | nb2 & q("A2") & nc2
          | nb2 & q("B3") & nb1 | nb2 & nb1 & nc2)
    d = q("B1") & q("C1") | q("B1") & q("B2")
    n = nb1 & ~q("B1") | nb2 & ~q("B2") | nc1 & ~q("C1") | nc2 & ~q("C2")

    fired = c1 & c2 & c3 & c4 & ~d & ~n & enabled[:, None, None]
    return fired, fired & eb1, fired & nb1


# the six templates of a region in priority order, as (row offset, column offset, assignment)
# from the template at the region's top-left tower minus one row
PRIORITY = ((0, 0, "c1"), (1, 0, "fired"), (2, 0, "b1"), (0, 1, "c1"), (1, 1, "fired"),
            (2, 1, "b1"))


def priority_positions(towers, settings):
    """Per plane and region, bit i - 1 set for each priority position i whose template fires
    and assigns into the region, and for each position whose template fires at all."""
    thresholds, enabled = plane_thresholds(settings)
    fired, to_b1, to_c1 = templates(towers.tower_class, thresholds, enabled)
    kinds = {"c1": to_c1, "fired": fired, "b1": to_b1}
    half = geo.CORE // 2
    assigning = np.zeros((geo.PLANES, half, half), dtype=np.int64)
    firing = np.zeros((geo.PLANES, half, half), dtype=np.int64)
    for position, (row, column, kind) in enumerate(PRIORITY):
        rows = slice(row, row + 2 * half, 2)
        columns = slice(column, column + 2 * half, 2)
        assigning |= kinds[kind][:, rows, columns].astype(np.int64) << position
        firing |= fired[:, rows, columns].astype(np.int64) << position
    return assigning, firing


def eg_regions(towers, settings):
    thresholds, enabled = plane_thresholds(settings)
    fired, to_b1, to_c1 = templates(towers.tower_class, thresholds, enabled)

    # assignments, dropped outside the core
    assigned = np.zeros((geo.PLANES, geo.ROWS, geo.COLS), dtype=bool)
    rows = slice(TEMPLATE_ROW0, TEMPLATE_ROW0 + TEMPLATE_ROWS)
    columns = slice(TEMPLATE_COL0, TEMPLATE_COL0 + TEMPLATE_COLS)
    assigned[:, rows, columns] |= to_b1
    assigned[:, TEMPLATE_ROW0 + 1:TEMPLATE_ROW0 + 1 + TEMPLATE_ROWS, columns] |= to_c1
    half = geo.CORE // 2
    core = assigned[:, LOW:HIGH, LOW:HIGH]
    eflag = core.reshape(geo.PLANES, half, 2, half, 2).any(axis=(2, 4))
    qflag = (towers.tower_class[LOW:HIGH, LOW:HIGH] == 0).reshape(half, 2, half, 2).all(axis=(1, 3))

    # highest plane with an e-flag wins
    any_flag = eflag.any(axis=0)
    winner = geo.PLANES - 1 - np.argmax(eflag[::-1], axis=0)
    code = np.where(any_flag, thresholds[winner], np.where(qflag, 0, 7))

    # inner 2x2 of every template
    eg, sat = towers.eg_et, towers.eg_sat
    top, left = TEMPLATE_ROW0, TEMPLATE_COL0
    inner = (eg[top:top + TEMPLATE_ROWS, left:left + TEMPLATE_COLS]
             + eg[top:top + TEMPLATE_ROWS, left + 1:left + 1 + TEMPLATE_COLS]
             + eg[top + 1:top + 1 + TEMPLATE_ROWS, left:left + TEMPLATE_COLS]
             + eg[top + 1:top + 1 + TEMPLATE_ROWS, left + 1:left + 1 + TEMPLATE_COLS])
    inner_sat = (sat[top:top + TEMPLATE_ROWS, left:left + TEMPLATE_COLS]
                 | sat[top:top + TEMPLATE_ROWS, left + 1:left + 1 + TEMPLATE_COLS]
                 | sat[top + 1:top + 1 + TEMPLATE_ROWS, left:left + TEMPLATE_COLS]
                 | sat[top + 1:top + 1 + TEMPLATE_ROWS, left + 1:left + 1 + TEMPLATE_COLS])

    kinds = {"c1": to_c1, "fired": fired, "b1": to_b1}
    cluster = np.zeros((geo.PLANES, half, half), dtype=np.int64)
    cluster_sat = np.zeros((geo.PLANES, half, half), dtype=bool)
    taken = np.zeros((geo.PLANES, half, half), dtype=bool)
    for row, column, kind in PRIORITY:
        pick = kinds[kind][:, row:row + 2 * half:2, column:column + 2 * half:2] & ~taken
        cluster = np.where(pick, inner[None, row:row + 2 * half:2, column:column + 2 * half:2],
                           cluster)
        cluster_sat = np.where(pick, inner_sat[None, row:row + 2 * half:2,
                                               column:column + 2 * half:2], cluster_sat)
        taken |= pick

    index = np.indices((half, half))
    cluster_et = np.where(any_flag, cluster[winner, index[0], index[1]], 0)
    cluster_flag = np.where(any_flag, cluster_sat[winner, index[0], index[1]], False)
    return code, eflag, cluster_et, cluster_flag


def priority_summary(crossings):
    """How the cluster ET priority order decided over the crossings of a test case."""
    totals = np.zeros(4, dtype=np.int64)
    positions = set()
    done = {}
    for crossing in crossings:
        result = crossing.physics
        if id(result) not in done:
            assigning, firing = priority_positions(result.towers, crossing.settings)
            assigning = assigning.reshape(geo.PLANES, -1)
            firing = firing.reshape(geo.PLANES, -1)
            eflag = result.region_eflag.reshape(geo.PLANES, -1)
            counts = np.zeros(4, dtype=np.int64)
            found = set()
            for region in np.flatnonzero(eflag.any(axis=0)):
                plane = int(np.flatnonzero(eflag[:, region])[-1])
                mask = int(assigning[plane, region])
                ahead = (mask & -mask) - 1
                others = np.delete(firing[:, region], plane)
                counts += (1, mask & (mask - 1) != 0, int(firing[plane, region]) & ahead != 0,
                           int(np.bitwise_or.reduce(others)) & ahead != 0)
                if mask & (mask - 1):
                    found.add(tuple(p + 1 for p in range(6) if mask >> p & 1))
            done[id(result)] = (counts, found)
        counts, found = done[id(result)]
        totals += counts
        positions |= found
    listed = ", ".join("+".join(map(str, item)) for item in sorted(positions)) or "none"
    return (f"priority: {totals[0]} candidate regions, {totals[1]} with more than one template "
            f"of the winning plane assigning into them (positions {listed}), {totals[2]} where a "
            f"template ahead in the order fired in the winning plane and assigned elsewhere, "
            f"{totals[3]} where one fired in another plane")


def super_towers(grid, combine=np.sum):
    """A (ROWS, COLS) tower grid folded to its (ROWS/2, COLS/2) super-towers."""
    return combine(grid.reshape(geo.ROWS // 2, 2, geo.COLS // 2, 2), axis=(1, 3))


def jets(towers, settings):
    supers = super_towers(towers.tower_et)
    supers_sat = super_towers(towers.tower_sat, np.any)
    low, size = geo.HALO // 2, geo.CORE // 2

    def shifted(array, row, column):
        return array[low - 1 + row:low - 1 + row + size, low - 1 + column:low - 1 + column + size]

    centre = shifted(supers, 1, 1)
    window = sum(shifted(supers, row, column) for row in range(3) for column in range(3))
    window_sat = np.zeros((size, size), dtype=bool)
    for row in range(3):
        for column in range(3):
            window_sat |= shifted(supers_sat, row, column)

    found = centre >= settings.jet_seed
    for row, column in ((0, 0), (0, 1), (0, 2), (1, 0)):
        found &= centre > shifted(supers, row, column)
    for row, column in ((1, 2), (2, 0), (2, 1), (2, 2)):
        found &= centre >= shifted(supers, row, column)

    return [(int(position), int(window.flat[position]), bool(window_sat.flat[position]))
            for position in np.flatnonzero(found)]


def reciprocal(count):
    return (WINDOW_SUPER_TOWERS * (1 << RECIPROCAL_SHIFT) + count // 2) // count


def excluded_super_towers(status):
    """Super-towers holding a tower of a link that is bad or masked in the crossing."""
    dead = np.isin(np.asarray(status)[geo.TOWER_LINK], EXCLUDING)
    return super_towers(dead, np.any)


def pileup(towers, status, settings):
    excluded = excluded_super_towers(status)
    if not settings.pileup_enable:
        nothing = np.zeros_like(excluded)
        return Pileup(False, 0, 0, 0, False, nothing, nothing)

    supers = super_towers(towers.tower_et)
    quiet = ~excluded & (supers < settings.pileup_quiet)
    count = int(quiet.sum())
    total = int(supers[quiet].sum())
    if count == 0 or count < settings.pileup_min_count:
        return Pileup(True, settings.pileup_fallback, count, total, True, excluded, quiet)
    estimate = (total * reciprocal(count) + (1 << (RECIPROCAL_SHIFT - 1))) >> RECIPROCAL_SHIFT
    return Pileup(True, estimate, count, total, False, excluded, quiet)


def window_excluded(excluded):
    """Excluded flag of every jet position, from the nine super-towers of its window."""
    low, size = geo.HALO // 2, geo.CORE // 2
    flags = np.zeros((size, size), dtype=bool)
    for row in range(3):
        for column in range(3):
            flags |= excluded[low - 1 + row:low - 1 + row + size,
                              low - 1 + column:low - 1 + column + size]
    return flags


def subtract(ranked, estimate):
    """The jet objects: W - P in the order of W, with the jets at or below P dropped."""
    if not estimate.enabled:
        return [(position, et, sat, False) for position, et, sat in ranked]
    flags = window_excluded(estimate.excluded)
    return [(position, et - estimate.estimate, sat, bool(flags.flat[position]))
            for position, et, sat in ranked if et > estimate.estimate]


def energy_sums(towers, settings):
    core_et = towers.tower_et[LOW:HIGH, LOW:HIGH]
    core_sat = towers.tower_sat[LOW:HIGH, LOW:HIGH]
    contributes = core_et >= settings.sum_threshold
    columns = np.where(contributes, core_et, 0).sum(axis=0)
    saturated = bool((contributes & core_sat).any())
    total = int(columns.sum())
    ex = int(((columns * settings.cos + 512) >> 10).sum())
    ey = int(((columns * settings.sin + 512) >> 10).sum())
    return total, ex, ey, saturated


def sum_word(value, saturated, signed):
    if signed:
        overflow = not SIGNED_LOW <= value <= SIGNED_HIGH
        field = min(max(value, SIGNED_LOW), SIGNED_HIGH) & SUM_LIMIT
    else:
        overflow = value > SUM_LIMIT
        field = min(value, SUM_LIMIT)
    return overflow << 21 | saturated << 20 | field


def process(raw, status, settings):
    """Payload of the object links for one crossing, before the header."""
    status = np.asarray(status)
    towers = calibrate(raw, status, settings)
    code, eflag, cluster_et, cluster_sat = eg_regions(towers, settings)
    found = jets(towers, settings)
    total, ex, ey, saturated = energy_sums(towers, settings)

    codes = code.ravel()
    candidates = [(-int(cluster_et.flat[r]), r) for r in range(geo.REGIONS) if 1 <= codes[r] <= 6]
    candidates.sort()
    eg_objects = []
    for _, region in candidates[:EG_OBJECTS]:
        eg_objects.append((region, int(codes[region]), int(cluster_et.flat[region]),
                           bool(cluster_sat.flat[region])))
    ranked = sorted(found, key=lambda jet: (-jet[1], jet[0]))[:JET_OBJECTS]
    estimate = pileup(towers, status, settings)
    jet_objects = subtract(ranked, estimate)

    payload = [0] * 32
    for slot, (region, region_code, et, sat) in enumerate(eg_objects):
        payload[slot] = 1 << 31 | region_code << 21 | region << 15 | sat << 14 | et
    for slot, (position, et, sat, excluded) in enumerate(jet_objects):
        payload[12 + slot] = 1 << 31 | excluded << 26 | position << 20 | sat << 19 | et
    payload[20] = sum_word(total, saturated, False)
    payload[21] = sum_word(ex, saturated, True)
    payload[22] = sum_word(ey, saturated, True)
    bad = [bool(value in (geo.STATUS_CRC, geo.STATUS_BCID, geo.STATUS_DOWN)) for value in status]
    payload[23] = sum(1 << link for link in range(min(32, geo.LINKS)) if bad[link])
    payload[24] = sum(1 << (link - 32) for link in range(32, geo.LINKS) if bad[link])
    payload[24] |= estimate.estimate << 4 | estimate.quiet_count << 20 | estimate.fallback << 28
    for word in range(7):
        value = 0
        for n in range(10):
            region = 10 * word + n
            if region < geo.REGIONS:
                value |= int(codes[region]) << (3 * n)
        payload[25 + word] = value

    flag_any = any(word >> 14 & 1 for word in payload[:12]) or any(
        word >> 19 & 1 for word in payload[12:20]) or any(word >> 20 & 3 for word in payload[20:23])
    return Physics(payload, any(bad), bool(flag_any), towers, code, eflag, cluster_et, cluster_sat,
                   ranked, (total, ex, ey, saturated), eg_objects, estimate, jet_objects)


def frame_words(physics, bcid, epoch, selfcheck):
    """The 36 output words: header and payload of object links 0 to 3."""
    status = physics.bad_any | physics.flag_any << 1 | epoch << 2 | selfcheck << 3
    out_bcid = (bcid + geo.OUTPUT_SLOTS) % 4096
    words = []
    for link in range(4):
        payload = physics.payload[8 * link:8 * link + 8]
        words.append(out_bcid << 20 | status << 16 | crc16_words(payload))
        words.extend(payload)
    return words
