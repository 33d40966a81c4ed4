import numpy as np

from . import geometry as geo
from . import monitor as mon
from . import regs
from . import traffic
from . import physics
from .case import ALL_LINKS, Case
from .chip import Model, ModelError

MONITOR_TESTS = {}

ACCEPT = 4
TEST_PULSE = 8


def test(function):
    MONITOR_TESTS[function.__name__] = function
    return function


def helpers():
    # gen imports this module, so its helpers are taken at run time
    from . import gen
    return gen


def new_case(name, seed):
    case = Case(name, seed)
    case.stim = mon.Stimulus()
    return case


def done(case):
    case.run()
    case.notes.append(case.model.monitor.note())
    return case


def stop(case, raw=None, links=ALL_LINKS):
    """Last crossing with a restart request and the six drain slots, the slot then waits."""
    slot = case.slot(raw, links=links, comment="restart")
    case.apb_write(slot, 2, regs.CTRL, regs.CTRL_RESTART, err=0)
    for _ in range(6):
        case.idle_slot(comment="drain")
    case.stim.idle(4)


def read_all(case, addresses):
    for address in addresses:
        case.stim.read(address)


def tower_bit(row, column):
    index = geo.CORE * (row - geo.HALO) + column - geo.HALO
    return index // 32, index % 32


def link_registers(link):
    return (mon.link_crc_count(link), mon.link_bcid_count(link), mon.link_down_count(link),
            mon.link_status(link))


def rates():
    return [mon.eg_rate(plane) for plane in range(1, geo.PLANES + 1)] + [mon.JET_RATE]


def every_register():
    addresses = []
    for link in range(geo.LINKS):
        addresses.extend(link_registers(link))
    addresses += rates()
    addresses += [mon.HOT_CTRL] + [mon.hot_map(word) for word in range(mon.MAP_WORDS)]
    addresses += [mon.OCCUPANCY, mon.SELFCHECK_STATUS, mon.SELFCHECK_COUNT, mon.SPY_CTRL,
                  mon.SPY_STATUS, mon.INJECT_CTRL, mon.inject_select(0), mon.inject_select(1)]
    return addresses


def shower_crossing(rng, energy=(12, 40)):
    """Isolated showers in the core that give e/gamma candidates in every plane in use."""
    raw = traffic.empty()
    for _ in range(int(rng.integers(2, 6))):
        row = int(rng.integers(geo.HALO, geo.ROWS - geo.HALO))
        column = int(rng.integers(geo.HALO, geo.COLS - geo.HALO))
        traffic.put(raw, row, column, traffic.code(float(rng.uniform(*energy))))
    return raw


# link counters and status

@test
def monitor_links():
    gen = helpers()
    case = new_case("monitor_links", 101)
    rng = case.rng
    settings = gen.menu_settings(rng)
    settings[regs.link_mask(1)] = 1 << (35 - 32)
    case.start(settings)
    case.stim.write(regs.IRQ_ENABLE, regs.IRQ_LINK_ERROR)
    case.stim.read(mon.link_status(0))
    case.skew = np.arange(geo.LINKS) % (geo.MAX_SKEW + 1)
    case.notes.append("link L has skew L mod 9, link 35 is masked, link 7 drops at crossing 30 "
                      "and returns at skew 2 with the crossing-zero at 61")

    zeros = (0, 61)
    total = 100
    erring = [link for link in range(geo.LINKS) if link not in (7, 20, 35)]
    plan = {number: [] for number in range(total)}

    def crc(link, value):
        return lambda slot: setattr(case.frame(slot, link), "crcxor", value)

    def bcid(link, bit):
        def edit(slot):
            frame = case.frame(slot, link)
            frame.bcid = frame.bcid ^ 1 << bit
        return edit

    # crc errors, crossing mismatches and both at once on two links per crossing
    for number in range(10, 41):
        for link in rng.choice(erring, size=2, replace=False):
            link = int(link)
            kind = number % 3
            if kind in (0, 2):
                plan[number].append(crc(link, int(rng.integers(1, 0x10000))))
            if kind in (1, 2):
                plan[number].append(bcid(link, int(rng.integers(0, 12))))
    for number in range(70, 74):
        plan[number].append(crc(3, 0x0101))

    # link 7 loses the end of a frame and stays silent until the next crossing-zero
    plan[30].append(lambda slot: setattr(case.frame(slot, 7), "gaps", (3, 4, 5, 6, 7, 8)))
    for number in range(31, 61):
        plan[number].append(lambda slot: case.drop(slot, 7))

    # link 20 loses a header and is down until the crossing-zero
    plan[45].append(lambda slot: setattr(case.frame(slot, 20), "gaps", (0,)))

    # one monitoring read per block, cycling over the faulty links and a few good ones
    watched = [7, 20, 3, 35, 0, 8, 17, 26, 34] + erring[:6]
    polls = []
    for link in watched:
        polls.extend(link_registers(link))
    control = {
        5: [("irq", 4, None)],
        50: [("read", regs.IRQ_STATUS), ("irq", 6, None)],
        55: [("write", regs.IRQ_STATUS, regs.IRQ_LINK_ERROR)],
        58: [("read", regs.IRQ_STATUS), ("irq", 6, None)],
        85: [("read", regs.IRQ_STATUS), ("irq", 6, None)],
        90: [("write", regs.IRQ_STATUS, 0xFF)],
        92: [("read", regs.IRQ_STATUS), ("irq", 6, None)],
    }

    for number in range(total):
        if number == 61:
            case.skew[7] = 2
        slot = case.slot(gen.moderate(rng), fc=1 if number in zeros else 0)
        for action in plan[number]:
            action(slot)
        if number in control:
            for entry in control[number]:
                if entry[0] == "read":
                    case.apb_read(slot, 2, entry[1])
                elif entry[0] == "write":
                    case.apb_write(slot, 2, entry[1], entry[2], err=0)
                else:
                    mon.check_irq(slot, entry[1])
        elif number + 1 not in control:
            case.apb_read(slot, 0, polls[number % len(polls)])
    stop(case, gen.moderate(rng))
    for link in range(geo.LINKS):
        read_all(case, link_registers(link))
    read_all(case, rates() + [regs.IRQ_STATUS])
    case.stim.write(mon.link_crc_count(3), 0)
    case.stim.write(mon.link_status(3), 0)
    read_all(case, [mon.link_crc_count(3), mon.link_status(3)])

    # every link at every other skew, each after a restart
    for shift in range(1, geo.MAX_SKEW + 1):
        case.skew = (np.arange(geo.LINKS) + shift) % (geo.MAX_SKEW + 1)
        for number in range(12):
            slot = case.slot(gen.moderate(rng), fc=1 if number == 0 else 0,
                             comment=f"skews shifted by {shift}" if number == 0 else "")
            if number == 4:
                case.frame(slot, (5 * shift) % 35).crcxor = 0x2000
            if number == 6:
                case.frame(slot, (5 * shift + 1) % 35).bcid ^= 0x800
            if number % 2:
                case.apb_read(slot, 0, mon.link_status(int(rng.integers(0, geo.LINKS))))
        stop(case, gen.moderate(rng))
        read_all(case, [mon.link_status(link) for link in range(geo.LINKS)])
        read_all(case, [mon.link_crc_count((5 * shift) % 35),
                        mon.link_bcid_count((5 * shift + 1) % 35)])
    case.stim.end(24)
    return done(case)


# hot towers and occupancy

@test
def monitor_hot():
    gen = helpers()
    case = new_case("monitor_hot", 102)
    rng = case.rng
    case.start(gen.menu_settings(rng))
    window, threshold = 16, 12
    case.stim.write(mon.HOT_CTRL, threshold << 16 | window)
    case.stim.write(regs.IRQ_ENABLE, regs.IRQ_HOT_TOWER)
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    case.notes.append(f"HOT_CTRL window {window}, threshold {threshold}")

    # tower a is active in every crossing, c in exactly 12 of 16, d in 11 and b in 8
    towers = {"a": (9, 13), "b": (12, 6), "c": (15, 15), "d": (4, 19), "e": (19, 4)}

    def grid(number, phase):
        raw = traffic.empty()
        position = number % window
        if phase < 2:
            traffic.put(raw, *towers["a"], 3)
        if position // 4 % 2 == 0:
            traffic.put(raw, *towers["b"], 2, 1)
        if phase == 0 and position < threshold:
            traffic.put(raw, *towers["c"], 0, 4)
        if position < threshold - 1:
            traffic.put(raw, *towers["d"], 7)
        if phase == 2:
            traffic.put(raw, *towers["e"], 1)
        traffic.put(raw, 2, 2, 9)
        traffic.put(raw, 21, 10, 9)
        if number >= 3 * window:
            raw = gen.moderate(rng, raw)
        return raw

    polls = [mon.hot_map(tower_bit(*towers[name])[0]) for name in ("a", "c", "e")]
    polls += [mon.OCCUPANCY, mon.HOT_CTRL]
    control = {
        20: [("read", regs.IRQ_STATUS), ("irq", 6)],
        22: [("write", regs.IRQ_STATUS, regs.IRQ_HOT_TOWER)],
        24: [("read", regs.IRQ_STATUS), ("irq", 6)],
        52: [("read", regs.IRQ_STATUS), ("irq", 6)],
    }
    total = 4 * window + 4
    for number in range(total):
        slot = case.slot(grid(number, min(number // window, 2)), fc=1 if number == 0 else 0)
        if number in control:
            for entry in control[number]:
                if entry[0] == "read":
                    case.apb_read(slot, 2, entry[1])
                elif entry[0] == "write":
                    case.apb_write(slot, 2, entry[1], entry[2], err=0)
                else:
                    mon.check_irq(slot, entry[1])
        elif number + 1 not in control:
            case.apb_read(slot, 0, polls[number % len(polls)])
    stop(case, grid(total, 2))
    read_all(case, [mon.hot_map(word) for word in range(mon.MAP_WORDS)])
    read_all(case, [mon.OCCUPANCY, mon.HOT_CTRL, regs.IRQ_STATUS])

    # a window of 0 never ends, so the map keeps its value
    case.stim.write(mon.HOT_CTRL, 1 << 16)
    case.stim.read(mon.HOT_CTRL)
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    for number in range(24):
        slot = case.slot(grid(number, 1), fc=1 if number == 0 else 0)
        case.apb_read(slot, 0, polls[number % len(polls)])
    stop(case, grid(0, 1))
    read_all(case, [mon.hot_map(word) for word in range(mon.MAP_WORDS)])

    # a threshold of 0 makes no tower hot
    case.stim.write(mon.HOT_CTRL, 4)
    for number in range(8):
        slot = case.slot(grid(number, 0), fc=1 if number == 0 else 0)
        case.apb_read(slot, 0, polls[number % 2])
    stop(case, grid(0, 0))
    read_all(case, [mon.hot_map(word) for word in range(mon.MAP_WORDS)])
    read_all(case, [mon.OCCUPANCY, regs.IRQ_STATUS])

    # a HOT_CTRL write in mid-traffic starts a window with the crossings released after it
    case.stim.write(mon.HOT_CTRL, 3 << 16 | 6)
    for number in range(20):
        slot = case.slot(grid(number, 0), fc=1 if number == 0 else 0)
        if number == 8:
            case.apb_write(slot, 3, mon.HOT_CTRL, 4 << 16 | 5, err=0)
        elif number != 9:
            case.apb_read(slot, 0, polls[number % len(polls)])
    stop(case, grid(0, 0))
    read_all(case, [mon.hot_map(word) for word in range(mon.MAP_WORDS)])
    read_all(case, [mon.OCCUPANCY, mon.HOT_CTRL])
    case.stim.end(24)
    return done(case)


# self-check

@test
def monitor_selfcheck():
    gen = helpers()
    case = new_case("monitor_selfcheck", 103)
    rng = case.rng
    menu = gen.menu_settings(rng)
    case.start(menu)
    case.stim.write(regs.IRQ_ENABLE, regs.IRQ_SELFCHECK)
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    threshold = 2
    selfcheck = 0b100101 | 1 << 8 | threshold << 16
    case.notes.append(f"self-check committed at block 12 with PLANE_CTRL {selfcheck:08x}, plane 2 "
                      "flags forced low for crossing 60")

    forced = 60
    quiet = range(forced - 3, forced + 4)
    polls = [mon.SELFCHECK_STATUS, mon.SELFCHECK_COUNT, mon.eg_rate(1), mon.eg_rate(2),
             mon.JET_RATE]
    total = 90
    for number in range(total):
        if number in quiet and number != forced:
            raw = traffic.empty()
        elif number == forced:
            raw = shower_crossing(rng, (17, 29))
        else:
            raw = shower_crossing(rng) if number % 2 else gen.moderate(rng)
        slot = case.slot(raw, fc=(1 if number == 0 else 0) | (2 if number == 12 else 0))
        if number == 9:
            case.apb_write(slot, 2, regs.PLANE_CTRL, selfcheck, err=0)
            case.apb_write(slot, 5, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
        elif number == forced + 2:
            mon.force_flags(slot, 0, 2, 27)
        elif number == 40:
            case.apb_read(slot, 2, regs.IRQ_STATUS)
            mon.check_irq(slot, 6)
        elif number == forced + 10:
            case.apb_read(slot, 2, regs.IRQ_STATUS)
            mon.check_irq(slot, 6)
        elif number == forced + 12:
            case.apb_write(slot, 0, mon.SELFCHECK_STATUS, 0x1, err=0)
        elif number == forced + 14:
            case.apb_write(slot, 0, mon.SELFCHECK_STATUS, 0x2, err=0)
        elif number == forced + 16:
            case.apb_write(slot, 0, mon.SELFCHECK_COUNT, 0, err=0)
        elif number in (8, 11, 13, 39, forced + 9, forced + 11, forced + 13, forced + 15):
            pass
        else:
            case.apb_read(slot, 0, polls[number % len(polls)])
    stop(case, gen.moderate(rng))
    read_all(case, [mon.SELFCHECK_STATUS, mon.SELFCHECK_COUNT] + rates() + [regs.IRQ_STATUS])
    case.stim.write(mon.SELFCHECK_STATUS, 0xFF)
    read_all(case, [mon.SELFCHECK_STATUS])
    case.stim.end(24)
    return done(case)


# spy buffer

def spy_control(trigger, source, base=0):
    return 1 | trigger << 1 | source << 3 | base << 8


@test
def monitor_spy():
    gen = helpers()
    case = new_case("monitor_spy", 104)
    rng = case.rng
    case.start(gen.menu_settings(rng))
    case.stim.write(regs.IRQ_ENABLE, regs.IRQ_SPY_DONE)
    captures = [
        ("immediate", 0, 0, 0),
        ("test pulse", 1, 1, 5),
        ("first link error", 2, 1, 34),
        ("first link error", 2, 0, 0),
        ("test pulse", 1, 0, 0),
        ("immediate", 0, 1, 0),
        ("immediate, then armed again for a test pulse in mid-capture", 0, 0, 0),
    ]
    for index, (title, trigger, source, base) in enumerate(captures):
        control = spy_control(trigger, source, base)
        case.notes.append(f"capture {index}: {title}, source {source}, base {base}, SPY_CTRL "
                          f"{control:04x}")
        case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
        case.slot(gen.moderate(rng), fc=1, comment=f"capture {index}")
        for _ in range(9):
            case.slot(gen.moderate(rng))

        # an arming write that is disarmed again before its trigger
        if index == 1:
            slot = case.slot(gen.moderate(rng), comment="armed and disarmed")
            case.apb_write(slot, 0, mon.SPY_CTRL, spy_control(1, 0), err=0)
            case.slot(gen.moderate(rng))
            slot = case.slot(gen.moderate(rng))
            case.apb_read(slot, 0, mon.SPY_STATUS)
            slot = case.slot(gen.moderate(rng))
            case.apb_write(slot, 0, mon.SPY_CTRL, 0, err=0)
            case.slot(gen.moderate(rng))
            slot = case.slot(gen.moderate(rng), fc=TEST_PULSE)
            case.apb_read(slot, 0, mon.SPY_STATUS)
            case.slot(gen.moderate(rng))

        slot = case.slot(gen.moderate(rng), comment="arm")
        case.apb_write(slot, 0, mon.SPY_CTRL, control, err=0)
        case.slot(gen.moderate(rng))
        slot = case.slot(gen.moderate(rng))
        case.apb_read(slot, 0, mon.SPY_CTRL)
        slot = case.slot(gen.moderate(rng))
        case.apb_read(slot, 0, mon.SPY_STATUS)
        rearm = index == len(captures) - 1
        for number in range(40):
            fc = TEST_PULSE if (trigger == 1 or rearm) and number in (4, 9) else 0
            slot = case.slot(gen.moderate(rng), fc=fc)
            if rearm and number == 2:
                case.apb_write(slot, 0, mon.SPY_CTRL, spy_control(1, 1, 20), err=0)
                continue
            if trigger == 2 and number in (6, 12):
                case.frame(slot, (7 * index + number) % geo.LINKS).crcxor = 0x0480
            if number % 4 == 1:
                case.apb_read(slot, 0, mon.SPY_STATUS)
            elif number % 4 == 3:
                case.apb_read(slot, 0, mon.SPY_DATA + 4 * int(rng.integers(0, mon.SPY_WORDS)))
            if number == 36:
                mon.check_irq(slot, 8)
        slot = case.slot(gen.moderate(rng))
        case.apb_read(slot, 2, regs.IRQ_STATUS)
        case.apb_write(slot, 5, regs.IRQ_STATUS, regs.IRQ_SPY_DONE, err=0)
        slot = case.slot(gen.moderate(rng))
        mon.check_irq(slot, 4)
        stop(case, gen.moderate(rng))
        read_all(case, [mon.SPY_CTRL, mon.SPY_STATUS])
        read_all(case, [mon.SPY_DATA + 4 * index for index in range(mon.SPY_WORDS)])

    # a write without byte 0 neither arms nor disarms
    case.stim.write(mon.SPY_CTRL, 0x0000_2A01, 0x2)
    read_all(case, [mon.SPY_CTRL, mon.SPY_STATUS])

    # a capture that meets a stop goes on with the slots after the next start
    index = len(captures)
    case.notes.append(f"capture {index}: immediate, input links from 12, across a restart")
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    case.slot(gen.moderate(rng), fc=1, comment=f"capture {index}")
    for _ in range(5):
        case.slot(gen.moderate(rng))
    slot = case.slot(gen.moderate(rng), comment="arm")
    case.apb_write(slot, 0, mon.SPY_CTRL, spy_control(0, 1, 12), err=0)
    for _ in range(3):
        case.slot(gen.moderate(rng))
    stop(case, gen.moderate(rng))
    read_all(case, [mon.SPY_STATUS])
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    case.slot(gen.moderate(rng), fc=1, comment="capture goes on")
    for number in range(12):
        slot = case.slot(gen.moderate(rng))
        if number % 2:
            case.apb_read(slot, 0, mon.SPY_STATUS)
    stop(case, gen.moderate(rng))
    read_all(case, [mon.SPY_CTRL, mon.SPY_STATUS, regs.IRQ_STATUS])
    read_all(case, [mon.SPY_DATA + 4 * index for index in range(mon.SPY_WORDS)])
    case.stim.end(24)
    return done(case)


@test
def monitor_spy_down():
    gen = helpers()
    case = new_case("monitor_spy_down", 157)
    rng = case.rng
    case.start(gen.menu_settings(rng))
    case.stim.write(regs.IRQ_ENABLE, regs.IRQ_SPY_DONE)
    base = geo.LINKS - 2
    header_lost, word_lost, crc_link = geo.LINKS - 1, 1, 0
    control = spy_control(2, 1, base)
    case.notes.append(f"armed on the first link error, input links from {base}, SPY_CTRL "
                      f"{control:04x}. Link {header_lost} loses a header and link {word_lost} a "
                      f"payload word, both stay down and later carry a CRC error and a crossing "
                      f"mismatch, then link {crc_link} has a CRC error and triggers the capture")
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    case.slot(gen.moderate(rng), fc=1, comment="crossing-zero")
    for _ in range(5):
        case.slot(gen.moderate(rng))
    slot = case.slot(gen.moderate(rng), comment="arm")
    case.apb_write(slot, 0, mon.SPY_CTRL, control, err=0)

    def edit(link, field, value):
        return lambda slot: setattr(case.frame(slot, link), field, value)

    def mismatch(link):
        def edit(slot):
            frame = case.frame(slot, link)
            frame.bcid ^= 0x020
        return edit

    # the two broken frames and the errors on the down links must not trigger
    faults = {
        3: edit(header_lost, "gaps", (0,)),
        6: edit(word_lost, "gaps", (4,)),
        9: edit(header_lost, "crcxor", 0x0810),
        12: mismatch(word_lost),
        24: edit(crc_link, "crcxor", 0x0480),
        30: edit(crc_link, "crcxor", 0x1001),
    }
    polls = [mon.SPY_STATUS, mon.link_status(header_lost), mon.SPY_CTRL,
             mon.link_status(word_lost)]
    for number in range(52):
        slot = case.slot(gen.moderate(rng))
        if number in faults:
            faults[number](slot)
        if number % 2:
            case.apb_read(slot, 0, polls[number // 2 % len(polls)])
        elif number % 6 == 4:
            case.apb_read(slot, 0, mon.SPY_DATA + 4 * int(rng.integers(0, mon.SPY_WORDS)))
        if number in (22, 50):
            mon.check_irq(slot, 8)
    slot = case.slot(gen.moderate(rng))
    case.apb_read(slot, 2, regs.IRQ_STATUS)
    case.apb_write(slot, 5, regs.IRQ_STATUS, regs.IRQ_SPY_DONE, err=0)
    slot = case.slot(gen.moderate(rng))
    mon.check_irq(slot, 4)
    stop(case, gen.moderate(rng))
    read_all(case, [mon.SPY_CTRL, mon.SPY_STATUS, regs.IRQ_STATUS])
    for link in (header_lost, word_lost, crc_link):
        read_all(case, link_registers(link))
    read_all(case, [mon.SPY_DATA + 4 * index for index in range(mon.SPY_WORDS)])
    case.stim.end(24)
    return done(case)


# pattern injection

def random_pattern(rng):
    """Payload words of small tower codes, so the pattern makes candidates and jets."""
    em = traffic.noise(rng, traffic.empty(), 0.6, top=6)
    for _ in range(12):
        traffic.shower(rng, em, int(rng.integers(geo.HALO, geo.ROWS - geo.HALO)),
                       int(rng.integers(geo.HALO, geo.COLS - geo.HALO)),
                       float(rng.uniform(8, 300)), (0, 1))
    traffic.jet(rng, em, int(rng.integers(4, 14)), int(rng.integers(4, 14)), 4,
                float(rng.uniform(20, 100)))
    return geo.pack_links(em)


@test
def monitor_inject():
    gen = helpers()
    case = new_case("monitor_inject", 105)
    rng = case.rng
    settings = gen.menu_settings(rng)
    settings[regs.link_mask(0)] = 1 << 9
    settings[regs.READOUT] = 1 << 16 | 8
    case.start(settings)
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    case.notes.append("link 9 is masked and link 22 sends no frames, both are injected; "
                      "readout latency 8, so the accept of block s reads crossing s - 8")
    silent = [link for link in ALL_LINKS if link != 22]

    def write_pattern(words):
        for word in range(8):
            for link in range(geo.LINKS):
                case.stim.write(mon.pattern(word, link), int(words[link, word]))

    # every link injected on every crossing
    words = random_pattern(rng)
    write_pattern(words)
    case.stim.write(mon.inject_select(0), 0xFFFF_FFFF)
    case.stim.write(mon.inject_select(1), 0xF)
    case.stim.write(mon.INJECT_CTRL, mon.INJECT_ENABLE | mon.INJECT_EVERY)
    read_all(case, [mon.INJECT_CTRL, mon.inject_select(0), mon.inject_select(1),
                    mon.pattern(0, 0), mon.pattern(7, 35)])
    for number in range(24):
        slot = case.slot(gen.moderate(rng), fc=1 if number == 0 else 0, links=silent)
        if number == 3:
            case.frame(slot, 4).crcxor = 0x0001
        if number == 5:
            case.apb_write(slot, 0, mon.pattern(2, 17), 0x1234_5678, err=1)
        elif number == 7:
            case.apb_read(slot, 0, mon.pattern(2, 17))
        elif number == 9:
            case.apb_read(slot, 0, mon.link_down_count(22))
        elif number == 11:
            case.apb_read(slot, 0, mon.link_status(22))
        elif number == 13:
            case.apb_read(slot, 0, mon.link_status(9))
        elif number == 15:
            case.apb_read(slot, 0, mon.link_crc_count(4))
        if number >= 8 and number % 3 == 0:
            slot.fc |= ACCEPT

    # disabled: a pattern write is refused up to t(N) + 28 of the last injected crossing
    slot = case.slot(gen.moderate(rng), links=silent, comment="injection disabled")
    case.apb_write(slot, 0, mon.INJECT_CTRL, 0, err=0)
    slot = case.slot(gen.moderate(rng), links=silent)
    case.apb_write(slot, 0, mon.pattern(0, 0), 0x0101_0101, err=1)
    for _ in range(2):
        case.slot(gen.moderate(rng), links=silent)
    slot = case.slot(gen.moderate(rng), links=silent)
    case.apb_write(slot, 0, mon.pattern(0, 0), 0x0202_0202, err=0)
    slot = case.slot(gen.moderate(rng), links=silent)
    case.apb_read(slot, 0, mon.pattern(0, 0))
    for number in range(7):
        case.slot(gen.moderate(rng), links=silent, fc=ACCEPT if number % 3 == 0 else 0)
    stop(case, gen.moderate(rng), links=silent)

    # injection on test-pulse crossings only, half of the links
    words = random_pattern(rng)
    write_pattern(words)
    case.stim.write(mon.inject_select(0), 0x5555_5555)
    case.stim.write(mon.inject_select(1), 0x5)
    case.stim.write(mon.INJECT_CTRL, mon.INJECT_ENABLE)
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    for number in range(30):
        fc = 1 if number == 0 else (TEST_PULSE if number % 5 == 2 else 0)
        if number >= 10 and number % 5 == 0:
            fc |= ACCEPT
        slot = case.slot(gen.moderate(rng), fc=fc, links=silent)
        if number == 14:
            case.apb_write(slot, 0, mon.pattern(5, 30), 0xFFFF_FFFF, err=1)
        elif number == 16:
            case.apb_read(slot, 0, mon.pattern(5, 30))

    # enabled by a write in mid-crossing, every crossing from the next one, and the selection
    # changed in mid-crossing
    slot = case.slot(gen.moderate(rng), links=silent, comment="enable in mid-crossing")
    case.apb_write(slot, 1, mon.INJECT_CTRL, mon.INJECT_ENABLE | mon.INJECT_EVERY, err=0)
    for number in range(12):
        slot = case.slot(gen.moderate(rng), links=silent, fc=ACCEPT if number == 9 else 0)
        if number == 2:
            case.apb_read(slot, 0, mon.INJECT_CTRL)
        elif number == 5:
            case.apb_write(slot, 1, mon.inject_select(0), 0x0F0F_0F0F, err=0)
        elif number == 7:
            case.apb_read(slot, 0, mon.inject_select(0))
    slot = case.slot(gen.moderate(rng), links=silent)
    case.apb_write(slot, 1, mon.INJECT_CTRL, 0, err=0)
    for number in range(10):
        case.slot(gen.moderate(rng), links=silent, fc=ACCEPT if number == 1 else 0)
    case.finish(gen.moderate(rng), links=silent,
                reads=[mon.INJECT_CTRL, mon.pattern(5, 30), mon.link_down_count(22),
                       mon.link_crc_count(4), mon.link_status(9)])
    return done(case)


# reset

@test
def monitor_reset():
    gen = helpers()
    case = new_case("monitor_reset", 106)
    rng = case.rng
    case.start(gen.menu_settings(rng))
    case.stim.write(mon.HOT_CTRL, 2 << 16 | 4)
    case.stim.write(mon.pattern(3, 12), 0xCAFE_0001)
    case.stim.write(mon.inject_select(1), 0x3)
    case.stim.write(mon.SPY_CTRL, spy_control(3, 1, 17))
    case.stim.write(regs.IRQ_ENABLE, 0xFF)
    read_all(case, [mon.HOT_CTRL, mon.pattern(3, 12), mon.SPY_CTRL, mon.SPY_STATUS])
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    polls = [mon.link_crc_count(5), mon.link_bcid_count(6), mon.link_down_count(33),
             mon.eg_rate(1), mon.JET_RATE, mon.OCCUPANCY]
    polls += [mon.hot_map(word) for word in range(mon.MAP_WORDS)]

    # read-only and unmapped writes are refused
    writes = {4: (mon.link_status(2), 0xFFFF), 8: (mon.spy_data(3, 4, 1), 1),
              12: (mon.SPY_STATUS, 3), 16: (0x1418, 5)}
    unmapped = (0x1240, 0x1418, 0x141C, 0x1424, 0x1524, 0x1534, 0x1608, 0x1708, 0x180C, 0x2900,
                0x4480, 0x7FFC)

    def traffic_run(count, comment):
        for number in range(count):
            slot = case.slot(gen.moderate(rng), fc=1 if number == 0 else 0,
                             links=[link for link in ALL_LINKS if link != 33],
                             comment=comment if number == 0 else "")
            if number % 4 == 1:
                case.frame(slot, 5).crcxor = 0x0010
            if number % 4 == 2:
                case.frame(slot, 6).bcid ^= 0x100
            if number in writes:
                address, value = writes[number]
                case.apb_write(slot, 0, address, value, err=1)
            elif number % 2 == 0:
                case.apb_read(slot, 0, polls[number // 2 % len(polls)])

    traffic_run(30, "traffic before the reset")

    # reset in mid-traffic, then a monitoring read in the first cycle after it
    slot = case.slot(gen.moderate(rng), links=[link for link in ALL_LINKS if case.skew[link] == 0],
                     comment="last block before reset")
    case.stim.reset(5)
    case.stim.read(mon.link_crc_count(5))
    read_all(case, every_register())
    read_all(case, [mon.pattern(3, 12), regs.IRQ_STATUS])
    read_all(case, unmapped)

    # the chip runs again after the reset
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    traffic_run(20, "traffic after the reset")
    slot = case.slot(gen.moderate(rng), links=[link for link in ALL_LINKS if case.skew[link] == 0],
                     comment="last block before the second reset")
    case.stim.reset(3)

    # crossing-zero and a monitoring read in the first cycle after the reset
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    slot = case.slot(gen.moderate(rng), fc=1, comment="first cycle after reset")
    case.apb_read(slot, 0, mon.link_down_count(33))
    slot = case.slot(gen.moderate(rng))
    case.apb_read(slot, 1, mon.HOT_CTRL)
    for number in range(10):
        case.slot(gen.moderate(rng))
    case.finish(gen.moderate(rng), reads=every_register())
    return done(case)


# requests that meet

# A write set up o cycles after t(N) completes o + 2 to o + 8 cycles after it, so these offsets
# make a clearing write meet the change of crossing N in every cycle of its window, whatever
# the wait states, with one offset to spare on each side
LINK_OFFSETS = range(mon.LINK_FIRST - 9, mon.LINK_LAST)
RATE_OFFSETS = range(mon.RATE_FIRST - 9, mon.RATE_LAST)
HOT_OFFSETS = range(mon.HOT_FIRST - 9, mon.HOT_LAST)


class Blocks:
    """Slot blocks planned ahead: traffic, fast commands and actions per block number."""

    def __init__(self, case, keyed=False):
        self.case = case
        self.raw = {}
        self.fc = {}
        self.actions = {}
        self.keyed = keyed
        self.keys = 0

    def at(self, block, action):
        self.actions.setdefault(block, []).append(action)

    def access(self, block, offset, kind, address, data=None, err=None):
        """An access whose setup cycle is offset cycles after the start of the block. With
        keyed, every write is a key."""
        block, phase = block + offset // geo.PHASES, offset % geo.PHASES
        if kind == "write":
            self.at(block, lambda slot: self.key(
                self.case.apb_write(slot, phase, address, data, err=err)))
        else:
            self.at(block, lambda slot: self.case.apb_read(slot, phase, address, data, err))

    def key(self, access):
        if self.keyed:
            self.keys += 1
            access.mark = self.keys

    def emit(self, default, count, links=ALL_LINKS):
        """The planned blocks, numbered from the next block of the case."""
        for number in range(count):
            raw = self.raw.get(number)
            raw = default() if raw is None else raw
            slot = self.case.slot(raw, fc=self.fc.get(number, 0), links=links)
            for action in self.actions.get(number, ()):
                action(slot)
        self.raw, self.fc, self.actions = {}, {}, {}


def meet_links():
    """A link for each fault kind, so each link counter is swept on its own link."""
    return {"crc": 1, "bcid": geo.LINKS // 2, "down": geo.LINKS - 2}


def link_fault(case, kind, link):
    def edit(slot):
        if kind == "crc":
            case.frame(slot, link).crcxor = 0x0040
        elif kind == "bcid":
            case.frame(slot, link).bcid ^= 0x004
        else:
            case.drop(slot, link)
    return edit


def eg_crossing(rng, showers=True, jet=True):
    """Isolated showers in the bands of classes 1, 2 and 4 of the menu, and a jet. The core of
    the reduced build holds one region, which a jet would spoil, so it takes one shower."""
    raw = traffic.empty()
    bands = ((8, 12), (17, 26), (8, 12), (40, 80)) if geo.REGIONS > 1 else ((8, 26),)
    for band in bands if showers else ():
        row = int(rng.integers(geo.HALO, geo.ROWS - geo.HALO))
        column = int(rng.integers(geo.HALO, geo.COLS - geo.HALO))
        traffic.put(raw, row, column, traffic.code(float(rng.uniform(*band))))
    if jet:
        corner = int(rng.integers(0, geo.ROWS - 4))
        traffic.jet(rng, raw, corner, corner, 3, float(rng.uniform(150, 300)))
    return raw


def rate_crossing(rng, settings, register):
    """A crossing that steps the register, drawn again until it does."""
    for _ in range(100):
        if geo.REGIONS > 1:
            raw = eg_crossing(rng)
        else:
            raw = eg_crossing(rng, showers=register != mon.JET_RATE,
                              jet=register == mon.JET_RATE)
        result = physics.process(raw, np.zeros(geo.LINKS, dtype=np.int64), settings)
        flags = result.region_eflag.reshape(geo.PLANES, -1)
        if register == mon.JET_RATE:
            amount = len(physics.jets(result.towers, settings))
        elif register == mon.eg_rate(1):
            amount = flags[0].sum()
        else:
            amount = flags[1].any()
        if amount:
            return raw
    raise ModelError(f"no crossing steps {mon.name(register)}")


def committed(values):
    shadow = regs.shadow_reset()
    shadow.update(values)
    return regs.Settings.from_shadow(shadow)


def sweep(registers, offsets):
    """(register, offset) of every point of a sweep, the registers taking turns."""
    return [(register, offset) for offset in offsets for register in registers]


def counter_sweeps(case, gen, menu, plan, steps):
    """Clearing writes swept across the steps of the link counters, the rate counters and the
    self-check, each section ending with a stop."""
    rng = case.rng

    # link counters: a fault on each link in two crossings, a crossing-zero after them that
    # realigns the down link, and a clearing write swept across the second fault
    links = meet_links()
    registers = {"crc": mon.link_crc_count(links["crc"]),
                 "bcid": mon.link_bcid_count(links["bcid"]),
                 "down": mon.link_down_count(links["down"])}
    base = len(case.stim.blocks())
    plan.fc[0] = 1
    event = 2
    for kind, offset in sweep(list(registers), LINK_OFFSETS):
        for number in (event - 1, event):
            for fault, link in links.items():
                plan.at(number, link_fault(case, fault, link))
        plan.fc[event + 1] = 1
        plan.access(event, offset, "write", registers[kind], 0, err=0)
        plan.access(event + 4, 0, "read", registers[kind])
        steps.append((registers[kind], base + event, offset))
        event += 6
    plan.emit(lambda: gen.moderate(rng), event)

    # rate counters: a step three crossings ahead, so the count is above the step, then a
    # clearing write swept across the next step, with quiet crossings around it
    registers = [mon.eg_rate(1), mon.JET_RATE]
    base = len(case.stim.blocks())
    plan.fc[0] = 1
    event = 3
    for register, offset in sweep(registers, RATE_OFFSETS):
        for number in range(event - 3, event + 7):
            plan.raw[number] = rate_crossing(rng, committed(menu), register) if (
                number in (event - 3, event)) else traffic.empty()
        plan.access(event, offset, "write", register, 0, err=0)
        plan.access(event + 7, 0, "read", register)
        steps.append((register, base + event, offset))
        event += 10
    plan.emit(traffic.empty, event)
    stop(case, traffic.empty())

    # self-check: plane 2 held low in a crossing with candidates gives a mismatch, with quiet
    # crossings around it, and the count and the status are cleared in turn by a write swept
    # across it
    selfcheck = 0b11 | 1 << 8 | 2 << 16
    case.stim.write(regs.PLANE_CTRL, selfcheck)
    case.stim.write(regs.CTRL, regs.CTRL_COMMIT_REQUEST)
    case.stim.read(regs.PLANE_CTRL, selfcheck, 0)
    base = len(case.stim.blocks())
    plan.fc[0] = 1
    event = 3
    clear = {mon.SELFCHECK_COUNT: 0, mon.SELFCHECK_STATUS: 0x2}
    for register, offset in sweep(list(clear), RATE_OFFSETS):
        plan.raw[event] = rate_crossing(rng, committed({**menu, regs.PLANE_CTRL: selfcheck}),
                                        mon.SELFCHECK_COUNT)
        plan.at(event + 2, lambda slot: mon.force_flags(slot, 0, 2, 27))
        plan.access(event, offset, "write", register, clear[register], err=0)
        plan.access(event + 7, 0, "read", register)
        steps.append((register, base + event, offset))
        event += 10
    plan.emit(traffic.empty, event)
    stop(case, traffic.empty())
    read_all(case, [mon.SELFCHECK_STATUS, mon.SELFCHECK_COUNT] + rates())


@test
def monitor_meet():
    gen = helpers()
    case = new_case("monitor_meet", 107)
    rng = case.rng
    menu = gen.menu_settings(rng)
    case.start(menu)
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    plan = Blocks(case)
    steps = []
    counter_sweeps(case, gen, menu, plan, steps)

    # hot towers: with a window of one crossing every crossing updates the map, and a
    # HOT_CTRL write of the same value swept across the update of one crossing decides only
    # whether that update is made. Tower 0 is active in every crossing and one other tower in
    # turn, so every map holds tower 0.
    hot_value = 1 << 16 | 1
    case.stim.write(mon.HOT_CTRL, hot_value)
    base = len(case.stim.blocks())
    plan.fc[0] = 1
    event = 2
    for offset in HOT_OFFSETS:
        plan.access(event, offset, "write", mon.HOT_CTRL, hot_value, err=0)
        plan.access(event + 5, 0, "read", mon.hot_map(0))
        plan.access(event + 6, 0, "read", mon.OCCUPANCY)
        steps.append((mon.HOT_CTRL, base + event, offset))
        event += 7
    others = min(32, geo.CORE * geo.CORE) - 1
    for number in range(event):
        raw = traffic.empty()
        for index in (0, 1 + number % others):
            row, column = divmod(index, geo.CORE)
            traffic.put(raw, geo.HALO + row, geo.HALO + column, 2, 1)
        plan.raw[number] = raw
    plan.emit(traffic.empty, event)
    stop(case, traffic.empty())
    case.stim.write(mon.HOT_CTRL, mon.HOT_CTRL_RESET)
    read_all(case, [mon.hot_map(0), mon.OCCUPANCY, mon.HOT_CTRL])

    # a PATTERN write set up in the cycle after the write that clears ENABLE is accepted
    case.stim.write(mon.INJECT_CTRL, mon.INJECT_ENABLE)
    case.stim.write(mon.pattern(4, 2), 0x0102_0304)
    case.stim.write(mon.INJECT_CTRL, 0)
    case.stim.write(mon.pattern(4, 3), 0x0506_0708)
    read_all(case, [mon.pattern(4, 2), mon.pattern(4, 3)])
    case.stim.end(24)

    done(case)
    check_steps(case, steps)
    return case


@test
def monitor_meet_spy():
    from .gen_meet_waits import keyed_runs

    gen = helpers()
    case = new_case("monitor_meet_spy", 110)
    rng = case.rng
    case.start(gen.menu_settings(rng))

    # spy buffer: an arming write for a test pulse swept across the sample of one, so the
    # capture starts after that pulse or after the next one, three slots later. Each write is
    # keyed, and with w wait states the write set up at phase 8 - w completes in the cycle of
    # the sample, which does not count.
    for phase in range(geo.PHASES):
        control = spy_control(1, 1, 3 * phase % geo.LINKS)
        case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
        case.slot(gen.moderate(rng), fc=1, comment=f"arming write {9 - phase} cycles before a "
                  "test pulse")
        case.slot(gen.moderate(rng))
        slot = case.slot(gen.moderate(rng))
        write = case.apb_write(slot, phase, mon.SPY_CTRL, control, err=0)
        write.mark = phase + 1
        for number in range(22):
            case.slot(gen.moderate(rng), fc=TEST_PULSE if number in (0, 3) else 0)
        stop(case, gen.moderate(rng))
        read_all(case, [mon.SPY_CTRL, mon.SPY_STATUS])
        read_all(case, [mon.SPY_DATA + 4 * index for index in range(mon.SPY_WORDS)])

    case.stim.end(24)
    model = keyed_runs(case, lambda stimulus: Model(stimulus).run())
    if model.monitor.branches[1:]:
        raise ModelError("monitor_meet_spy: a keyed arming write leaves a trigger open")

    # with every count, the write set up at phase 8 - w is the last whose pulse is left out
    pulses = sorted(cycle for cycle, value in model.timeline.fast.items()
                    if value & TEST_PULSE)
    met = 0
    for write in (access for access in model.timeline.accesses if access.mark):
        sample = min(cycle for cycle in pulses if cycle > write.setup)
        met += sample - write.setup - 1 in range(mon.min_waits(write.addr), mon.MAX_WAITS + 1)
    if met != mon.MAX_WAITS:
        raise ModelError(f"monitor_meet_spy: {met} writes can complete in the cycle of a sample")
    case.notes.append(f"arming writes set up 9 to 1 cycles before the sample of a test pulse, "
                      "input links from base 0, 3, 6 and on, each write keyed")
    case.notes.append(model.monitor.note())
    return case


def step_of(crossing, register):
    """What crossing N adds to a swept register."""
    if mon.LINK_BASE <= register < mon.LINK_BASE + 16 * geo.LINKS:
        kind = (register - mon.LINK_BASE) // 4 % 4
        link = (register - mon.LINK_BASE) // 16
        status = (geo.STATUS_CRC, geo.STATUS_BCID, geo.STATUS_DOWN)[kind]
        return int(crossing.status[link] == status)
    if register == mon.HOT_CTRL:
        return int((crossing.raw != 0).sum())
    flags = crossing.physics.region_eflag.reshape(geo.PLANES, -1)
    if register == mon.eg_rate(1):
        return int(flags[0].sum())
    if register == mon.JET_RATE:
        return len(physics.jets(crossing.physics.towers, crossing.settings))
    return int(crossing.settings.selfcheck and flags[1].any())


def check_steps(case, steps):
    """Every swept write must meet a step, or the sweep proves nothing."""
    crossings = {crossing.block: crossing for crossing in case.model.crossings}
    swept = {}
    for register, block, offset in steps:
        amount = step_of(crossings[block], register)
        if not amount:
            raise ModelError(f"{case.name}: block {block} does not step {mon.name(register)}")
        swept.setdefault(mon.name(register), []).append((offset, amount))
    for register, points in swept.items():
        case.notes.append(f"{register}: {len(points)} writes set up {points[0][0]} to "
                          f"{points[-1][0]} cycles after t(N) of a crossing N that changes it")


# readout of the reduced build

@test
def readout_small():
    """Readout at the sizes of the reduced build, where a window is readable only at s - 4."""
    from .gen_readout import ACCEPT as READOUT_ACCEPT, Plan, ReadoutCase, full_core, readout_value
    from .readout import RO_WATERMARK, Ready

    gen = helpers()
    held = 64
    case = ReadoutCase("readout_small", 108, Ready("random", held, 0))
    rng = case.rng
    settings = gen.menu_settings(rng)
    settings[regs.READOUT] = readout_value(4, 1)
    case.start(settings)
    case.stim.write(RO_WATERMARK, 6 << 16 | 10)
    case.stim.read(RO_WATERMARK, 6 << 16 | 10, 0)
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    plan = Plan(case, rng)
    capacity = 4 * geo.DERAND_EVENTS
    case.notes.append(f"L 4 and W 1, stream held until block {held}, {capacity} crossings in "
                      "the derandomizer, throttle marks 10 and 6")

    def crossing(fc=0, comment=""):
        raw = gen.moderate(rng)
        if rng.random() < 0.5:
            raw = full_core(rng, raw)
        slot = case.slot(raw, fc=fc, comment=comment)
        if fc & READOUT_ACCEPT:
            plan.accepts.append(3)
        if rng.random() < 0.15:
            case.frame(slot, int(rng.integers(0, geo.LINKS))).crcxor = 0x0200
        plan.count += 1
        return slot

    plan.crossing = crossing

    # accepts every three slots while the stream is held fill the derandomizer, and the
    # accepts after it is full are dropped
    crossing(fc=1 | READOUT_ACCEPT, comment="crossing-zero and accept, window before the start")
    plan.run_to(3)
    crossing(fc=READOUT_ACCEPT, comment="window at slot -1")
    plan.run_to(6)
    plan.run_to(held + 6, accept_every=3, first=6)

    # the stream drains, then accepts at every spacing from 3 to 9 slots
    plan.run_to(held + 40)
    spacing = 3
    while spacing <= 9:
        crossing(fc=READOUT_ACCEPT, comment=f"accept {spacing} slots after the previous one")
        plan.run_to(plan.count + spacing - 1)
        spacing += 1

    # windows out of reach are in error, and W 0 is read as 1
    for latency, window in ((4, 2), (5, 1), (3, 1), (4, 3), (4, 0), (4, 1)):
        plan.commit(latency, window)
        plan.run_to(plan.count + 4)
        crossing(fc=READOUT_ACCEPT, comment=f"accept with L {latency} W {window}")
        plan.run_to(plan.count + 3)

    # accepts in the restart drain read their windows, then a new crossing-zero
    plan.run_to(plan.count + 6)
    slot = crossing(comment="restart")
    case.apb_write(slot, 3, regs.CTRL, regs.CTRL_RESTART, err=0)
    case.idle_slot(fc=READOUT_ACCEPT, comment="drain 1, accept, window before the restart")
    plan.accepts.append(3)
    for number in range(2, 7):
        fc = READOUT_ACCEPT if number == 4 else 0
        case.idle_slot(fc=fc, comment=f"drain {number}")
        if fc:
            plan.accepts.append(3)
    case.idle_slot(comment="stop, waiting")
    restart = plan.count + 6
    plan.count = restart
    crossing(fc=1, comment="crossing-zero after the restart")
    plan.run_to(restart + 4)
    crossing(fc=READOUT_ACCEPT, comment="window at the new crossing-zero")
    plan.run_to(restart + 30, accept_every=4, first=restart + 8)
    case.close(gen.moderate(rng), accepts=plan.accepts)
    return case


# monitoring at any size, for the reduced build

@test
def monitor_small():
    """Link counters, hot towers, spy buffer, injection with its readout records and the
    register map, with every link number taken from the build."""
    from .gen_readout import ACCEPT as READOUT_ACCEPT, ReadoutCase, readout_value
    from .readout import Ready

    gen = helpers()
    case = ReadoutCase("monitor_small", 109, Ready("random", 0, 0))
    case.stim = mon.Stimulus()
    rng = case.rng
    links = geo.LINKS
    settings = gen.menu_settings(rng)
    settings[regs.READOUT] = readout_value(4, 1)
    case.start(settings)
    case.stim.write(regs.IRQ_ENABLE, regs.IRQ_LINK_ERROR | regs.IRQ_HOT_TOWER | regs.IRQ_SPY_DONE)
    case.skew = np.arange(links) % (geo.MAX_SKEW + 1)
    accepts = []
    down = links - 1
    case.notes.append(f"link L has skew L mod 9, link {down} drops at crossing 12 and returns "
                      "at the crossing-zero of crossing 30")

    # link faults on every link in turn, one link down for a while, hot towers over windows
    # of four crossings with a threshold of three
    case.stim.write(mon.HOT_CTRL, 3 << 16 | 4)
    core = [(row, column) for row in range(geo.HALO, geo.ROWS - geo.HALO)
            for column in range(geo.HALO, geo.COLS - geo.HALO)]
    polls = [mon.link_crc_count(link) for link in range(links)]
    polls += [mon.link_status(down), mon.hot_map(0), mon.OCCUPANCY, mon.link_bcid_count(2)]
    for number in range(48):
        raw = traffic.empty()
        for index, (row, column) in enumerate(core):
            # tower index k is active in k + 1 of every four crossings
            if number % 4 <= index % 4:
                traffic.put(raw, row, column, 1 + index % 7, index % 3)
        fc = 1 if number in (0, 30) else 0
        if number % 6 == 5:
            fc |= READOUT_ACCEPT
            accepts.append(3)
        slot = case.slot(raw, fc=fc)
        if number % 3 == 0 and number < 36:
            case.frame(slot, number // 3 % links).crcxor = 0x0800
        if number % 5 == 1 and number < 36:
            case.frame(slot, (number + 2) % links).bcid ^= 0x010
        if 12 <= number < 30:
            case.drop(slot, down)
        if number == 45:
            case.apb_read(slot, 2, regs.IRQ_STATUS)
            mon.check_irq(slot, 6)
        elif number % 2 == 0:
            case.apb_read(slot, 0, polls[number // 2 % len(polls)])
    stop(case, traffic.empty())
    for link in range(links):
        read_all(case, link_registers(link))
    read_all(case, [mon.hot_map(0), mon.OCCUPANCY, regs.IRQ_STATUS])
    case.stim.write(regs.IRQ_STATUS, 0xFF)

    # spy captures: input links from a base that wraps, then the object links on a test pulse
    for control, title in ((spy_control(0, 1, links - 2), "input links wrapping"),
                           (spy_control(1, 0), "object links on a test pulse")):
        case.notes.append(f"spy capture, {title}, SPY_CTRL {control:04x}")
        case.slot(gen.moderate(rng), fc=1, comment=title)
        slot = case.slot(gen.moderate(rng))
        case.apb_write(slot, 0, mon.SPY_CTRL, control, err=0)
        for number in range(22):
            slot = case.slot(gen.moderate(rng), fc=TEST_PULSE if number == 3 else 0)
            if number % 4 == 1:
                case.apb_read(slot, 0, mon.SPY_STATUS)
        stop(case, gen.moderate(rng))
        read_all(case, [mon.SPY_CTRL, mon.SPY_STATUS])
        read_all(case, [mon.SPY_DATA + 4 * index for index in range(mon.SPY_WORDS)])

    # injection on every other link and every crossing, one injected link silent, records of
    # the injected crossings read out
    silent = 2
    chosen = sum(1 << link for link in range(0, links, 2))
    for word in range(8):
        for link in range(links):
            case.stim.write(mon.pattern(word, link), int(rng.integers(0, 1 << 32)) & 0x0F0F_0F0F)
    case.stim.write(mon.inject_select(0), chosen)
    case.stim.write(mon.inject_select(1), 0xF)
    case.stim.write(mon.INJECT_CTRL, mon.INJECT_ENABLE | mon.INJECT_EVERY)
    read_all(case, [mon.inject_select(0), mon.inject_select(1), mon.INJECT_CTRL])
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, links)
    sending = [link for link in range(links) if link != silent]
    for number in range(20):
        fc = 1 if number == 0 else 0
        if number >= 6 and number % 3 == 0:
            fc |= READOUT_ACCEPT
            accepts.append(3)
        slot = case.slot(gen.moderate(rng), fc=fc, links=sending)
        if number == 7:
            case.apb_write(slot, 0, mon.pattern(1, 1), 0x1234_5678, err=1)
        elif number == 9:
            case.apb_read(slot, 0, mon.link_status(silent))
        elif number == 11:
            case.apb_read(slot, 0, mon.link_down_count(silent))
    slot = case.slot(gen.moderate(rng), links=sending, comment="injection off")
    case.apb_write(slot, 0, mon.INJECT_CTRL, 0, err=0)
    for number in range(8):
        fc = READOUT_ACCEPT if number == 4 else 0
        if fc:
            accepts.append(3)
        case.slot(gen.moderate(rng), fc=fc, links=sending)

    # the map of the build: the registers of links past the last are unmapped
    slot = case.slot(gen.moderate(rng), links=sending, comment="last crossing, restart")
    case.apb_write(slot, 2, regs.CTRL, regs.CTRL_RESTART, err=0)
    for _ in range(6):
        case.idle_slot(comment="drain")
    case.stim.idle(case.drain_cycles(accepts, case.readout.ready.pattern))
    read_all(case, [mon.link_down_count(silent), mon.link_status(silent), mon.pattern(1, 1),
                    mon.pattern(7, links - 1)])
    read_all(case, [mon.eg_rate(plane) for plane in range(1, geo.FULL.planes + 1)])
    read_all(case, [mon.hot_map(word) for word in range(8)])
    for address in (mon.link_crc_count(links), mon.link_status(35), mon.pattern(0, links),
                    mon.pattern(7, 35), mon.JET_RATE + 4):
        if address not in mon.REGISTERS:
            case.stim.write(address, 0xFFFF_FFFF)
            case.stim.read(address, 0, 1)
    case.stim.end(24)
    case.run()
    case.notes.append(case.model.monitor.note())
    return case


# the meets of INJECT_CTRL and IRQ_STATUS register themselves here
from . import gen_meet  # noqa: E402,F401
