import numpy as np

from . import geometry as geo

CHIP_ID = 0x494C4331

# control registers
ID = 0x0000
CTRL = 0x0004
STATUS = 0x0008
IRQ_STATUS = 0x000C
IRQ_ENABLE = 0x0010
BCID = 0x0014
SLOT_INDEX = 0x0018
CZ_IGNORED_COUNT = 0x001C
DEFER_COUNT = 0x0020
COMMIT_COUNT = 0x0024
REFUSED_COUNT = 0x0028
SCRATCH = 0x002C

CONTROL = (ID, CTRL, STATUS, IRQ_STATUS, IRQ_ENABLE, BCID, SLOT_INDEX, CZ_IGNORED_COUNT,
           DEFER_COUNT, COMMIT_COUNT, REFUSED_COUNT, SCRATCH)
COUNTERS = (CZ_IGNORED_COUNT, DEFER_COUNT, COMMIT_COUNT, REFUSED_COUNT)
READ_ONLY = (ID, STATUS, BCID, SLOT_INDEX)

CTRL_COMMIT_REQUEST = 1 << 0
CTRL_RESTART = 1 << 1

STATUS_RUNNING = 1 << 0
STATUS_DRAINING = 1 << 1
STATUS_WAITING = 1 << 2
STATUS_COMMIT_PENDING = 1 << 3
STATUS_COMMIT_DEFERRED = 1 << 4
STATUS_EPOCH = 1 << 5

IRQ_COMMIT_DONE = 1 << 0
IRQ_CZ_IGNORED = 1 << 1
IRQ_LINK_ERROR = 1 << 2
IRQ_SELFCHECK = 1 << 3
IRQ_DERAND_OVERFLOW = 1 << 4
IRQ_WINDOW_ERROR = 1 << 5
IRQ_SPY_DONE = 1 << 6
IRQ_HOT_TOWER = 1 << 7

# shadow registers
CLASS_CFG = 0x0100
QUIET_BOUND = 0x0118
BAND_EDGE = 0x0120
RATIO_CUT = 0x0140
PLANE_CTRL = 0x0160
JET_SEED = 0x0164
SUM_THRESHOLD = 0x0168
READOUT = 0x016C
LINK_MASK = 0x0170
GEOM_MASK = 0x0180
PILEUP_CTRL = 0x01A0
PILEUP_FALLBACK = 0x01A4
ROW_FACTOR = 0x0200
COL_FACTOR = 0x0280

MON_FIRST, MON_LAST = 0x1000, 0x7FFF
READOUT_FIRST, READOUT_LAST = 0x8000, 0x80FF


def class_cfg(code):
    return CLASS_CFG + 4 * (code - 1)


def band_edge(index):
    return BAND_EDGE + 4 * index


def ratio_cut(band):
    return RATIO_CUT + 4 * band


def link_mask(word):
    return LINK_MASK + 4 * word


def geom_mask(word):
    return GEOM_MASK + 4 * word


def row_factor(row):
    return ROW_FACTOR + 4 * row


def col_factor(column):
    return COL_FACTOR + 4 * column


def _shadow_table(geometry):
    # address: (implemented bits, reset value)
    links = 3 * geometry.rows // 2
    groups = (geometry.rows // 2) * (geometry.cols // 2)
    core = geometry.rows - 2 * geometry.halo
    table = {}
    for code in range(1, 7):
        table[class_cfg(code)] = (0x0001_0FFF, (1 << 16) | 16 * code)
    table[QUIET_BOUND] = (0xFFF, 8)
    for index in range(5):
        table[band_edge(index)] = (0xFFF, 64 * (index + 1))
    for band in range(6):
        table[ratio_cut(band)] = (0xFF, 64)
    table[PLANE_CTRL] = (0x0007_013F, 0x0001_003F)
    table[JET_SEED] = (0x7FFF, 32)
    table[SUM_THRESHOLD] = (0x1FFF, 0)
    table[READOUT] = (0x0003_01FF, 0x0001_0064)
    for word in range(-(-links // 32)):
        table[link_mask(word)] = ((1 << min(links - 32 * word, 32)) - 1, 0)
    for word in range(-(-groups // 32)):
        table[geom_mask(word)] = ((1 << min(groups - 32 * word, 32)) - 1, 0)
    table[PILEUP_CTRL] = (0x0FFF_FF01, 0x0010_0100)
    table[PILEUP_FALLBACK] = (0xFFFF, 0)
    for row in range(geometry.rows):
        table[row_factor(row)] = (0x03FF_03FF, 0x03FF_03FF)
    for column in range(core):
        table[col_factor(column)] = (0x0FFF_0FFF, 0)
    return table


def _follow_geometry():
    Settings._cache.clear()


# every build keeps the registers of the full build, and a smaller one ignores the settings of
# rows, columns, links, groups and planes that it does not have
SHADOW = _shadow_table(geo.FULL)

CONTROL_MASK = {
    ID: 0xFFFF_FFFF, CTRL: 0x3, STATUS: 0x3F, IRQ_STATUS: 0xFF, IRQ_ENABLE: 0xFF,
    BCID: 0xFFF, SLOT_INDEX: 0xFFFF, CZ_IGNORED_COUNT: 0xFFFF_FFFF, DEFER_COUNT: 0xFFFF_FFFF,
    COMMIT_COUNT: 0xFFFF_FFFF, REFUSED_COUNT: 0xFFFF_FFFF, SCRATCH: 0xFFFF_FFFF,
}

CONTROL_RESET = {
    ID: CHIP_ID, CTRL: 0, STATUS: STATUS_WAITING, IRQ_STATUS: 0, IRQ_ENABLE: 0, BCID: 0,
    SLOT_INDEX: 0, CZ_IGNORED_COUNT: 0, DEFER_COUNT: 0, COMMIT_COUNT: 0, REFUSED_COUNT: 0,
    SCRATCH: 0,
}

NAMES = {
    ID: "ID", CTRL: "CTRL", STATUS: "STATUS", IRQ_STATUS: "IRQ_STATUS", IRQ_ENABLE: "IRQ_ENABLE",
    BCID: "BCID", SLOT_INDEX: "SLOT_INDEX", CZ_IGNORED_COUNT: "CZ_IGNORED_COUNT",
    DEFER_COUNT: "DEFER_COUNT", COMMIT_COUNT: "COMMIT_COUNT", REFUSED_COUNT: "REFUSED_COUNT",
    SCRATCH: "SCRATCH", QUIET_BOUND: "QUIET_BOUND", PLANE_CTRL: "PLANE_CTRL",
    JET_SEED: "JET_SEED", SUM_THRESHOLD: "SUM_THRESHOLD", READOUT: "READOUT",
    PILEUP_CTRL: "PILEUP_CTRL", PILEUP_FALLBACK: "PILEUP_FALLBACK",
}
for _code in range(1, 7):
    NAMES[class_cfg(_code)] = f"CLASS_CFG[{_code}]"
for _index in range(5):
    NAMES[band_edge(_index)] = f"BAND_EDGE[{_index}]"
    NAMES[geom_mask(_index)] = f"GEOM_MASK[{_index}]"
for _band in range(6):
    NAMES[ratio_cut(_band)] = f"RATIO_CUT[{_band}]"
for _word in range(2):
    NAMES[link_mask(_word)] = f"LINK_MASK[{_word}]"
for _row in range(geo.FULL.rows):
    NAMES[row_factor(_row)] = f"ROW_FACTOR[{_row}]"
for _column in range(geo.FULL.rows - 2 * geo.FULL.halo):
    NAMES[col_factor(_column)] = f"COL_FACTOR[{_column}]"


def name(address):
    return NAMES.get(address, f"0x{address:04X}")


def region_of(address):
    """Which part of the map an address falls in: control, shadow, mon, readout or unmapped."""
    address &= 0xFFFC
    if address in CONTROL_MASK:
        return "control"
    if address in SHADOW:
        return "shadow"
    if MON_FIRST <= address <= MON_LAST:
        return "mon"
    if READOUT_FIRST <= address <= READOUT_LAST:
        return "readout"
    return "unmapped"


def strobe_mask(strobe):
    mask = 0
    for byte in range(4):
        if strobe >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return mask


def merge(old, data, strobe, implemented):
    mask = strobe_mask(strobe)
    return int(((old & ~mask) | (data & mask)) & implemented)


def readback(address, value):
    """Expected read of a shadow register after writing value."""
    return value & SHADOW[address][0]


def shadow_reset():
    return {address: reset for address, (_, reset) in SHADOW.items()}


def signed12(value):
    value &= 0xFFF
    return value - 0x1000 if value & 0x800 else value


class Settings:
    """One bank of committed settings, decoded from the shadow registers it was copied from."""

    _cache = {}

    @classmethod
    def from_shadow(cls, shadow):
        key = tuple(int(shadow[address]) for address in sorted(SHADOW))
        settings = cls._cache.get(key)
        if settings is None:
            settings = cls(dict(shadow), len(cls._cache))
            cls._cache[key] = settings
        return settings

    def __init__(self, shadow, ident):
        self.ident = ident
        shadow = {address: int(value) for address, value in shadow.items()}
        self.shadow = shadow
        classes = [shadow[class_cfg(code)] for code in range(1, 7)]
        self.class_threshold = np.array([value & 0xFFF for value in classes], dtype=np.int64)
        self.class_electron = np.array([bool(value >> 16 & 1) for value in classes])
        self.quiet_bound = shadow[QUIET_BOUND] & 0xFFF
        self.band_edge = np.array([shadow[band_edge(i)] & 0xFFF for i in range(5)], dtype=np.int64)
        self.ratio_cut = np.array([shadow[ratio_cut(b)] & 0xFF for b in range(6)], dtype=np.int64)
        plane = shadow[PLANE_CTRL]
        self.plane_enable = np.array([bool(plane >> p & 1) for p in range(geo.PLANES)])
        self.selfcheck = bool(plane >> 8 & 1)
        self.selfcheck_threshold = plane >> 16 & 0x7
        self.jet_seed = shadow[JET_SEED] & 0x7FFF
        self.sum_threshold = shadow[SUM_THRESHOLD] & 0x1FFF
        readout = shadow[READOUT]
        self.readout_latency = readout & 0x1FF
        self.readout_window = readout >> 16 & 0x3
        rows = [shadow[row_factor(row)] for row in range(geo.ROWS)]
        self.em_factor = np.array([value & 0x3FF for value in rows], dtype=np.int64)
        self.had_factor = np.array([value >> 16 & 0x3FF for value in rows], dtype=np.int64)
        columns = [shadow[col_factor(c)] for c in range(geo.CORE)]
        self.cos = np.array([signed12(value) for value in columns], dtype=np.int64)
        self.sin = np.array([signed12(value >> 16) for value in columns], dtype=np.int64)
        links = 0
        for word in range(-(-geo.LINKS // 32)):
            links |= shadow[link_mask(word)] << (32 * word)
        self.link_mask = np.array([bool(links >> link & 1) for link in range(geo.LINKS)])
        groups = 0
        for word in range(-(-geo.GROUPS // 32)):
            groups |= shadow[geom_mask(word)] << (32 * word)
        self.geom_mask = np.array([bool(groups >> group & 1) for group in range(geo.GROUPS)])
        pileup = shadow[PILEUP_CTRL]
        self.pileup_enable = bool(pileup & 1)
        self.pileup_min_count = pileup >> 8 & 0xFF
        self.pileup_quiet = pileup >> 16 & 0xFFF
        self.pileup_fallback = shadow[PILEUP_FALLBACK] & 0xFFFF
        self._tables = None

    def layer_tables(self):
        """ET of every code for every row, EM and HAD, as (ROWS, 256) arrays."""
        if self._tables is None:
            energy = geo.ENERGY[None, :]
            em = (energy * self.em_factor[:, None] + 512) >> 10
            had = (energy * self.had_factor[:, None] + 512) >> 10
            em[:, 0xFF] = 4095
            had[:, 0xFF] = 4095
            self._tables = (em, had)
        return self._tables


geo.follow(_follow_geometry)
