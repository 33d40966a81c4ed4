import numpy as np

from . import geometry as geo
from . import monitor as mon
from . import regs
from .chip import ModelError
from .gen_monitor import done, helpers, link_registers, new_case, read_all, stop, tower_bit

HOT_TESTS = {}

CROSSING_ZERO = 1
RESYNC = 2
WINDOW = 8
THRESHOLD = 6
WINDOWS = 9
GOOD, CRC, BCID, DOWN, MASKED = (geo.STATUS_GOOD, geo.STATUS_CRC, geo.STATUS_BCID,
                                 geo.STATUS_DOWN, geo.STATUS_MASKED)

# status of the faulty link where it is not good, and whether its towers end each window hot
FAULTS = {9: CRC, 11: CRC, 13: CRC, 18: BCID, 21: BCID, 42: MASKED, 43: MASKED, 44: MASKED,
          45: MASKED, 46: MASKED, 47: MASKED, 48: MASKED, 66: CRC, 69: CRC}
FAULTS.update(dict.fromkeys(range(28, 32), DOWN))
FAULTS.update(dict.fromkeys(range(49, 56), DOWN))
HOT_AFTER = (True, False, True, False, True, False, False, True, True)


def test(function):
    HOT_TESTS[function.__name__] = function
    return function


def busy_core(gen, rng):
    """Traffic with every core tower active, an empty one taking the smallest EM code, so
    only link faults keep a tower out of the counts."""
    raw = gen.moderate(rng)
    core = raw[geo.HALO:geo.ROWS - geo.HALO, geo.HALO:geo.COLS - geo.HALO]
    core[core == 0] = 1
    return raw


def check_intent(case, faulty, towers):
    crossings = case.model.crossings[:WINDOW * WINDOWS]
    for number, crossing in enumerate(crossings):
        wanted = FAULTS.get(number, GOOD)
        seen = int(crossing.status[faulty])
        if seen != wanted:
            raise ModelError(f"{case.name}: link {faulty} has status {seen} in crossing {number}, "
                             f"the case means {wanted}")
    for window, hot in enumerate(HOT_AFTER):
        first = WINDOW * window
        counts = sum(int(crossing.raw[towers[0]] != 0)
                     for crossing in crossings[first:first + WINDOW])
        if (counts >= THRESHOLD) != hot:
            raise ModelError(f"{case.name}: the towers of link {faulty} count {counts} in "
                             f"window {window}, the case means them {'hot' if hot else 'not hot'}")


@test
def monitor_hot_links():
    gen = helpers()
    case = new_case("monitor_hot_links", 151)
    rng = case.rng
    menu = gen.menu_settings(rng)
    case.start(menu)
    case.stim.write(mon.HOT_CTRL, THRESHOLD << 16 | WINDOW)
    case.stim.write(regs.IRQ_ENABLE, regs.IRQ_HOT_TOWER)
    case.stim.read(mon.HOT_CTRL)
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)

    # the link of the first core tower takes every fault, one window after the other
    first = (geo.HALO, geo.HALO)
    faulty = int(geo.TOWER_LINK[first])
    towers = list(zip(*np.nonzero((geo.TOWER_LINK == faulty)[geo.HALO:geo.ROWS - geo.HALO,
                                                              geo.HALO:geo.COLS - geo.HALO])))
    towers = [(geo.HALO + int(row), geo.HALO + int(column)) for row, column in towers]
    words = sorted({tower_bit(*tower)[0] for tower in towers})
    case.notes.append(f"link {faulty} carries core towers " + ", ".join(map(str, towers))
                      + f", HOT_CTRL window {WINDOW} threshold {THRESHOLD}, crc errors in "
                      "crossings 9, 11, 13, 66 and 69, crossing mismatches in 18 and 21, "
                      "silent in 28, masked by a commit from 42 to 48 and down until the "
                      "crossing-zero 56")
    polls = [mon.hot_map(word) for word in words] + [mon.OCCUPANCY, mon.link_status(faulty)]
    mask_word = regs.link_mask(faulty // 32)
    mask = {mask_word: menu.get(mask_word, 0) | 1 << faulty % 32}
    unmask = {mask_word: menu.get(mask_word, 0)}

    accesses = {
        38: [("write", 4, mask_word, mask[mask_word], 0),
             ("write", 6, regs.CTRL, regs.CTRL_COMMIT_REQUEST, 0)],
        43: [("write", 1, mask_word, unmask[mask_word], 0),
             ("write", 3, regs.CTRL, regs.CTRL_COMMIT_REQUEST, 0)],
    }
    for window in range(WINDOWS):
        start = WINDOW * window
        accesses.setdefault(start + 5, []).append(("read", 2, regs.IRQ_STATUS, None, None))
        accesses.setdefault(start + 6, []).append(
            ("write", 2, regs.IRQ_STATUS, regs.IRQ_HOT_TOWER, 0))
    fast = {41: RESYNC, 48: RESYNC}

    total = WINDOW * WINDOWS
    for number in range(total):
        fc = fast.get(number, 0) | (CROSSING_ZERO if number % WINDOW == 0 else 0)
        sending = [link for link in range(geo.LINKS) if not (number == 28 and link == faulty)]
        slot = case.slot(busy_core(gen, rng), fc=fc, links=sending,
                         comment=f"window {number // WINDOW}" if number % WINDOW == 0 else "")
        fault = FAULTS.get(number)
        if fault == CRC:
            case.frame(slot, faulty).crcxor = 0x0100
        elif fault == BCID:
            case.frame(slot, faulty).bcid ^= 0x020
        for kind, phase, address, value, err in accesses.get(number, ()):
            if kind == "write":
                case.apb_write(slot, phase, address, value, err=err)
            else:
                case.apb_read(slot, phase, address, value, err)
        if number not in accesses and number % 2:
            case.apb_read(slot, 0, polls[number // 2 % len(polls)])
    stop(case, busy_core(gen, rng))
    read_all(case, [mon.hot_map(word) for word in range(mon.MAP_WORDS)])
    read_all(case, [mon.OCCUPANCY, regs.IRQ_STATUS] + list(link_registers(faulty)))
    case.stim.end(24)
    done(case)
    check_intent(case, faulty, towers)
    return case
