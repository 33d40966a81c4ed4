from dataclasses import dataclass

import numpy as np

PHASES = 9
LATENCY = 54
OUTPUT_SLOTS = 6
MAX_SKEW = 8
PAYLOAD_WORDS = 8
COLUMNS_PER_WORD = 3

STATUS_GOOD = 0
STATUS_CRC = 1
STATUS_BCID = 2
STATUS_DOWN = 3
STATUS_MASKED = 4


@dataclass(frozen=True)
class Geometry:
    """Parameters of one build of il_l1calo."""

    name: str
    rows: int
    cols: int
    halo: int
    planes: int
    pipe_depth: int
    derand_events: int


FULL = Geometry("full", 24, 24, 4, 6, 512, 16)
REDUCED = Geometry("reduced", 6, 6, 2, 2, 4, 4)
GEOMETRIES = {geometry.name: geometry for geometry in (FULL, REDUCED)}

# modules that keep tables sized by the geometry register here to be rebuilt by use()
_followers = []


def follow(rebuild):
    _followers.append(rebuild)
    rebuild()


def _energy_table():
    codes = np.arange(256)
    exponent = codes >> 5
    mantissa = codes & 0x1F
    shifted = (32 + mantissa) << np.maximum(exponent - 1, 0)
    return np.where(exponent == 0, mantissa, shifted).astype(np.int64)


# linear energy of every code, 0xFF included (its user handles the saturation marker)
ENERGY = _energy_table()


def link_rows(link):
    base = 2 * (link % LINKS_PER_COLUMN)
    return base, base + 1


def link_column(link, word):
    """Column of payload word 1..8 of a link, COLS or more for a word that carries no tower."""
    return COLUMNS_PER_WORD * (word - 1) + link // LINKS_PER_COLUMN


def use(geometry):
    """Make every module of the model follow the given build. The full build is the default."""
    global CURRENT, ROWS, COLS, HALO, CORE, PLANES, LINKS, LINKS_PER_COLUMN, GROUPS, REGIONS
    global PIPE_DEPTH, DERAND_EVENTS, TOWER_LINK, WORD_ROW, WORD_COLUMN, WORD_USED, GROUP
    if isinstance(geometry, str):
        geometry = GEOMETRIES[geometry]
    CURRENT = geometry
    ROWS, COLS, HALO, PLANES = geometry.rows, geometry.cols, geometry.halo, geometry.planes
    PIPE_DEPTH, DERAND_EVENTS = geometry.pipe_depth, geometry.derand_events
    CORE = ROWS - 2 * HALO
    LINKS = COLUMNS_PER_WORD * ROWS // 2
    LINKS_PER_COLUMN = ROWS // 2
    GROUPS = (ROWS // 2) * (COLS // 2)
    REGIONS = (CORE // 2) ** 2

    # link carrying every tower
    rows, columns = np.indices((ROWS, COLS))
    TOWER_LINK = LINKS_PER_COLUMN * (columns % COLUMNS_PER_WORD) + rows // 2

    # tower positions of payload word w (index w - 1) of link L, even row in bits 15:0
    links, words = np.indices((LINKS, PAYLOAD_WORDS))
    WORD_ROW = 2 * (links % LINKS_PER_COLUMN)
    WORD_COLUMN = link_column(links, words + 1)
    WORD_USED = WORD_COLUMN < COLS

    GROUP = (COLS // 2) * (rows // 2) + columns // 2
    for rebuild in _followers:
        rebuild()
    return geometry


use(FULL)


def pack_links(raw):
    """Payload words (LINKS, 8) carrying a (ROWS, COLS) grid of 16-bit tower codes.

    Words whose column is COLS or more are 0 here; the caller may fill them."""
    raw = np.asarray(raw, dtype=np.uint32)
    column = np.where(WORD_USED, WORD_COLUMN, 0)
    even = raw[WORD_ROW, column]
    odd = raw[WORD_ROW + 1, column]
    return np.where(WORD_USED, even | (odd << 16), 0).astype(np.uint32)


def unpack_links(words, keep):
    """Grid of tower codes from payload words (LINKS, 8) of the links where keep is set."""
    raw = np.zeros((ROWS, COLS), dtype=np.uint32)
    words = np.asarray(words, dtype=np.uint32)
    links = np.nonzero(keep)[0]
    if links.size:
        used = WORD_USED[links]
        rows = WORD_ROW[links][used]
        columns = WORD_COLUMN[links][used]
        chosen = words[links][used]
        raw[rows, columns] = chosen & 0xFFFF
        raw[rows + 1, columns] = chosen >> 16
    return raw


def code_for_energy(energy):
    """Largest code below 0xFF whose linear energy does not exceed the given one (arrays too)."""
    codes = np.searchsorted(ENERGY[:255], np.asarray(energy), side="right") - 1
    return np.maximum(codes, 0)
