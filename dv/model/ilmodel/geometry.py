import numpy as np

ROWS = 24
COLS = 24
HALO = 4
CORE = ROWS - 2 * HALO
PLANES = 6
LINKS = 3 * ROWS // 2
LINKS_PER_COLUMN = ROWS // 2
GROUPS = (ROWS // 2) * (COLS // 2)
REGIONS = (CORE // 2) ** 2
PHASES = 9
LATENCY = 54
OUTPUT_SLOTS = 6
MAX_SKEW = 8

STATUS_GOOD = 0
STATUS_CRC = 1
STATUS_BCID = 2
STATUS_DOWN = 3
STATUS_MASKED = 4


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
    """Column of payload word 1..8 of a link."""
    return 3 * (word - 1) + link // LINKS_PER_COLUMN


def _tower_link():
    table = np.zeros((ROWS, COLS), dtype=np.int64)
    for row in range(ROWS):
        for column in range(COLS):
            table[row, column] = LINKS_PER_COLUMN * (column % 3) + row // 2
    return table


# link carrying every tower
TOWER_LINK = _tower_link()

# tower positions of payload word w (index w - 1) of link L, even row in bits 15:0
WORD_ROW = np.array([[2 * (link % LINKS_PER_COLUMN)] * 8 for link in range(LINKS)])
WORD_COLUMN = np.array([[link_column(link, word) for word in range(1, 9)] for link in range(LINKS)])

GROUP = np.array([[12 * (row // 2) + column // 2 for column in range(COLS)] for row in range(ROWS)])


def pack_links(raw):
    """Payload words (LINKS, 8) carrying a (ROWS, COLS) grid of 16-bit tower codes."""
    raw = np.asarray(raw, dtype=np.uint32)
    even = raw[WORD_ROW, WORD_COLUMN]
    odd = raw[WORD_ROW + 1, WORD_COLUMN]
    return (even | (odd << 16)).astype(np.uint32)


def unpack_links(words, keep):
    """Grid of tower codes from payload words (LINKS, 8) of the links where keep is set."""
    raw = np.zeros((ROWS, COLS), dtype=np.uint32)
    words = np.asarray(words, dtype=np.uint32)
    links = np.nonzero(keep)[0]
    if links.size:
        rows = WORD_ROW[links]
        columns = WORD_COLUMN[links]
        raw[rows, columns] = words[links] & 0xFFFF
        raw[rows + 1, columns] = words[links] >> 16
    return raw


def code_for_energy(energy):
    """Largest code below 0xFF whose linear energy does not exceed the given one (arrays too)."""
    codes = np.searchsorted(ENERGY[:255], np.asarray(energy), side="right") - 1
    return np.maximum(codes, 0)
