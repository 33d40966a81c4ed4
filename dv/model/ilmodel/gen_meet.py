import copy

from . import geometry as geo
from . import monitor as mon
from . import regs
from . import traffic
from .chip import Model, ModelError
from .gen_monitor import (ACCEPT, TEST_PULSE, Blocks, committed, helpers, link_fault, new_case,
                          rate_crossing, spy_control, stop, test, tower_bit)
from .monitor import Masked
from .stim import DONT_CARE, Apb, Slot

# A control write set up o cycles after t(N) completes at o + 1 and holds from o + 2, so these
# offsets put the clear from two cycles ahead of the window of the cause to three after it
IRQ_LINK_OFFSETS = range(mon.LINK_FIRST - 4, mon.LINK_LAST + 2)
IRQ_HOT_OFFSETS = range(mon.HOT_FIRST - 4, mon.HOT_LAST + 2)

# A monitoring write set up o cycles after t(N) completes in o + 2 to o + 8, so it may apply to
# crossing N from o = -7 to o = -2. The sweep adds one offset on each side.
INJECT_OFFSETS = range(-9, 1)

# slot blocks from the release of a held stream to the block by which it must have drained
RELEASE_BLOCKS = 12

HOT_WINDOW = 8


def accesses(stimulus):
    for item in stimulus.items:
        if isinstance(item, Apb):
            yield item
        elif isinstance(item, Slot):
            yield from item.apb


def merge(first, second):
    """One read expectation for two runs of the model."""
    if DONT_CARE in (first, second):
        return DONT_CARE
    if not isinstance(first, Masked) and not isinstance(second, Masked):
        return first if first == second else Masked({first, second})
    masks = [value.mask if isinstance(value, Masked) else 0xFFFF_FFFF for value in (first, second)]
    datas = [value.data if isinstance(value, Masked) else value for value in (first, second)]
    mask = masks[0] & masks[1] & ~(datas[0] ^ datas[1])
    if not mask:
        return DONT_CARE
    merged = Masked({0})
    merged.mask, merged.data = mask, datas[0] & mask
    return merged


def run_both_orders(case):
    """Run the model with every undecided INJECT_CTRL write taken before its slot start and
    again after it. Both runs must give the same object frames, and a read is checked on the
    bits in which the two runs agree."""
    models = []
    for order in ("early", "late"):
        stimulus = copy.deepcopy(case.stim)
        model = Model(stimulus)
        model.inject_order = order
        models.append((model.run(), stimulus))
    (early, early_stim), (late, late_stim) = models
    if early.obj_lines() != late.obj_lines():
        raise ModelError(f"{case.name}: the object frames depend on the order of an INJECT_CTRL "
                         "write and a slot start")
    pinned = masked = 0
    for access, first, second in zip(accesses(case.stim), accesses(early_stim),
                                      accesses(late_stim)):
        if first.err != second.err:
            raise ModelError(f"{case.name}: pslverr of {mon.name(access.addr)} at cycle "
                             f"{first.access} depends on the order")
        access.err = first.err
        if not access.write:
            access.data = merge(first.data, second.data)
            if access.data == first.data == second.data:
                pinned += 1
            else:
                masked += 1
    for access, err in case.intents:
        if access.err != err:
            raise ModelError(f"{case.name}: the write of {mon.name(access.addr)} was meant to "
                             f"give pslverr {err}, the model gives {access.err}")
    case.model = early
    case.notes.append(f"reads: {pinned} the same in both orders, {masked} checked on the bits "
                      "in which the orders agree")
    return early, late


def injected_blocks(model):
    return {crossing.block for crossing in model.crossings if crossing.injected.any()}


# pattern injection against its slot start

@test
def monitor_meet_inject():
    case = new_case("monitor_meet_inject", 111)
    rng = case.rng

    # one core tower of the lowest code, below every threshold of the menu, so an injected
    # crossing sends the frame of an empty one and shows only in the activity counts
    settings = {regs.SUM_THRESHOLD: 0x1FFF, regs.JET_SEED: 0x7FFF}
    case.start(settings)
    row = geo.HALO + int(rng.integers(0, geo.CORE))
    column = geo.HALO + int(rng.integers(0, geo.CORE))
    grid = traffic.empty()
    traffic.put(grid, row, column, 1)
    link = int(geo.TOWER_LINK[row, column])
    words = geo.pack_links(grid)[link]
    for word in range(8):
        case.stim.write(mon.pattern(word, link), int(words[word]))
    case.stim.write(mon.inject_select(link // 32), 1 << link % 32)
    case.stim.write(mon.HOT_CTRL, 1 << 16 | HOT_WINDOW)
    map_word, bit = tower_bit(row, column)
    case.notes.append(f"tower ({row}, {column}) on link {link}, HOT_MAP[{map_word}] bit {bit}")

    # test pulse in crossing 3 of each window of eight, ENABLE set or cleared by a write swept
    # around its slot start, and the map of the window read in the next one
    plan = Blocks(case)
    plan.fc[0] = 1
    points = [("enable", offset) for offset in INJECT_OFFSETS]
    points += [("disable", offset) for offset in INJECT_OFFSETS]
    swept = []
    for index, (kind, offset) in enumerate(points):
        first = HOT_WINDOW * index
        pulse = first + 3
        plan.fc[pulse] = plan.fc.get(pulse, 0) | TEST_PULSE
        if kind == "enable":
            plan.access(pulse, offset, "write", mon.INJECT_CTRL, mon.INJECT_ENABLE, err=0)
            plan.access(pulse + 2, 0, "write", mon.INJECT_CTRL, 0, err=0)
        else:
            plan.access(first + 1, 0, "write", mon.INJECT_CTRL, mon.INJECT_ENABLE, err=0)
            plan.access(pulse, offset, "write", mon.INJECT_CTRL, 0, err=0)
        plan.access(first + HOT_WINDOW + 4, 0, "read", mon.hot_map(map_word))
        swept.append((kind, offset, pulse))
    base = len(case.stim.blocks())
    plan.emit(traffic.empty, HOT_WINDOW * len(points) + 5)
    stop(case, traffic.empty())
    case.stim.read(mon.INJECT_CTRL)
    case.stim.write(mon.inject_select(link // 32), 0)
    case.stim.read(mon.hot_map(map_word))
    case.stim.end(24)

    early, late = run_both_orders(case)
    early_blocks, late_blocks = injected_blocks(early), injected_blocks(late)
    either = 0
    for kind, offset, pulse in swept:
        block = base + pulse
        outcome = {block in early_blocks, block in late_blocks}
        if kind == "enable" and offset <= INJECT_OFFSETS[0] + 1 and outcome != {True}:
            raise ModelError(f"enabling write {offset} cycles from t(N) should inject crossing N")
        if kind == "disable" and offset <= INJECT_OFFSETS[0] + 1 and outcome != {False}:
            raise ModelError(f"disabling write {offset} cycles from t(N) should stop crossing N")
        if offset >= INJECT_OFFSETS[-1] - 1 and outcome != {kind == "disable"}:
            raise ModelError(f"{kind} write {offset} cycles from t(N) should leave crossing N "
                             "as it was")
        either += len(outcome) > 1
    others = (early_blocks | late_blocks) - {base + pulse for _, _, pulse in swept}
    if others:
        raise ModelError(f"blocks {sorted(others)} injected outside the swept crossings")
    case.notes.append(f"INJECT_CTRL: {len(points) // 2} enabling and {len(points) // 2} "
                      f"disabling writes set up {INJECT_OFFSETS[0]} to {INJECT_OFFSETS[-1]} "
                      f"cycles after t(N) of a test-pulse crossing N, {either} of them may "
                      "complete on either side of t(N)")
    case.notes.append(case.model.monitor.note())
    return case


# clearing writes of IRQ_STATUS against a new cause

def watch_irq(plan, numbers):
    """irq checked in every cycle of the blocks where the model pins it down, each block
    once."""
    watched = plan.__dict__.setdefault("irq_watched", set())
    for number in numbers:
        if number not in watched:
            watched.add(number)
            plan.at(number, lambda slot: [mon.check_irq(slot, phase, optional=True)
                                          for phase in range(geo.PHASES)])


def irq_note(monitor):
    return (f"IRQ_STATUS reads: {monitor.irq_reads['checked']} exact, "
            f"{monitor.irq_reads['masked']} masked; irq: {monitor.irq_pins['pinned']} cycles "
            f"checked, {monitor.irq_pins['open']} open")


def hot_crossing(rng):
    """One active core tower of the lowest code, so a window of one crossing makes it hot."""
    raw = traffic.empty()
    traffic.put(raw, geo.HALO + int(rng.integers(0, geo.CORE)),
                geo.HALO + int(rng.integers(0, geo.CORE)), 1)
    return raw


@test
def monitor_meet_irq():
    case = new_case("monitor_meet_irq", 112)
    rng = case.rng
    case.start()
    case.stim.write(mon.HOT_CTRL, 1 << 16 | 1)
    case.stim.read(regs.IRQ_STATUS, 0, 0)
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    link = int(rng.integers(0, geo.LINKS))
    case.notes.append(f"CRC errors on link {link}, a window of one crossing with threshold 1")

    # each point: IRQ_ENABLE set to the bit that the point moves, a cause of bit A three
    # crossings ahead, the new cause of bit B in crossing N, a write of 1 to bit A swept across
    # the window of B, a read after both, then every bit cleared and read as 0
    link_error = regs.IRQ_LINK_ERROR
    hot_tower = regs.IRQ_HOT_TOWER
    points = [(link_error, link_error, offset) for offset in IRQ_LINK_OFFSETS]
    points += [(hot_tower, link_error, offset) for offset in IRQ_LINK_OFFSETS]
    points += [(hot_tower, hot_tower, offset) for offset in IRQ_HOT_OFFSETS]
    points += [(link_error, hot_tower, offset) for offset in IRQ_HOT_OFFSETS]
    plan = Blocks(case)
    plan.fc[0] = 1
    reads = []
    period = 10
    for index, (cleared, caused, offset) in enumerate(points):
        first = 2 + period * index
        event = first + 3
        for number, bit in ((first, cleared), (event, caused)):
            if bit == link_error:
                plan.at(number, link_fault(case, "crc", link))
            else:
                plan.raw[number] = hot_crossing(rng)
        enable = caused if cleared == caused else cleared
        plan.access(first, 0, "write", regs.IRQ_ENABLE, enable, err=0)
        plan.access(event, offset, "write", regs.IRQ_STATUS, cleared, err=0)
        plan.access(first + 8, 0, "read", regs.IRQ_STATUS)
        plan.access(first + 9, 0, "write", regs.IRQ_STATUS, 0xFF, err=0)
        plan.access(first + 9, 4, "read", regs.IRQ_STATUS, 0, 0)
        reads.append((cleared, caused, offset, first + 8))
    count = 2 + period * len(points)
    watch_irq(plan, range(1, count))
    base = len(case.stim.blocks())
    plan.emit(traffic.empty, count)
    stop(case, traffic.empty())
    case.stim.read(regs.IRQ_STATUS, 0, 0)
    case.stim.end(24)

    case.run()
    monitor = case.model.monitor
    names = {link_error: "LINK_ERROR", hot_tower: "HOT_TOWER"}
    windows = {link_error: (mon.LINK_FIRST, mon.LINK_LAST),
               hot_tower: (mon.HOT_FIRST, mon.HOT_LAST)}
    blocks = case.stim.blocks()
    summary = {}
    for cleared, caused, offset, block in reads:
        access, = [access for access in blocks[base + block].apb if not access.write]
        data = access.data
        exact = not isinstance(data, Masked)
        low, high = windows[caused]
        if cleared != caused:
            expected = caused
        elif offset + 2 <= low:
            expected = caused
        elif offset + 2 > high:
            expected = 0
        else:
            expected = None
        if expected is not None and not (exact and data & (cleared | caused) == expected):
            raise ModelError(f"write of {names[cleared]} {offset} cycles after t(N) of a cause of "
                             f"{names[caused]}: the read should give {expected:x}, not {data:x}")
        key = f"{names[cleared]} written, {names[caused]} raised"
        counts = summary.setdefault(key, [offset, offset, 0, 0])
        counts[1] = offset
        counts[2 if exact else 3] += 1
    for key, (low, high, exact, masked) in summary.items():
        case.notes.append(f"{key}: {exact + masked} writes set up {low} to {high} cycles after "
                          f"t(N), {exact} reads exact, {masked} with the bit open")
    case.notes.append(irq_note(monitor))
    case.notes.append(monitor.note())
    return case


# clearing writes of IRQ_STATUS against the other causes, with irq checked where it is pinned

class Cause:
    """One cause of an IRQ_STATUS bit, raised by what `place` puts around block b, in one
    cycle of t(b) + first to t(b) + last. `lead` blocks before b hold its set-up, and two
    causes of the kind are at least `spacing` blocks apart."""

    def __init__(self, name, bit, first, last, place, lead=0, spacing=3):
        self.name, self.bit, self.first, self.last = name, bit, first, last
        self.place, self.lead, self.spacing = place, lead, spacing

    def offsets(self):
        # a control write set up o cycles after t(b) completes at o + 1 and clears from o + 2
        return range(self.first - 4, self.last + 2)


def crossing_zero_off_phase(plan, block, phase=4):
    plan.at(block, lambda slot: slot.fcat.append((phase, 1)))


def irq_points(pairs, causes):
    return [(cleared, caused, offset) for cleared, caused in pairs
            for offset in causes[caused].offsets()]


def sweep_irq(case, plan, causes, points, start=0):
    """Lay out the points from block start of the plan. Each point writes IRQ_ENABLE, raises
    the cleared bit, then the swept bit with the write of 1 to the cleared bit set up offset
    cycles after t(b), reads IRQ_STATUS after both, clears every bit and reads 0. Returns the
    read blocks and the first free block."""
    reads = []
    block = start
    last_cause = {}
    for cleared, caused, offset in points:
        first, second = causes[cleared], causes[caused]
        enable = second.bit if cleared == caused else first.bit
        plan.access(block, 0, "write", regs.IRQ_ENABLE, enable, err=0)
        early = max(block + 1 + first.lead, last_cause.get(cleared, -99) + first.spacing)

        # the first cause is over two cycles before the earliest swept write can clear
        apart = -(-(first.last - second.first + 6) // geo.PHASES) + 1
        late = early + max(3, second.lead + 1, apart)
        if cleared == caused:
            late = max(late, early + first.spacing)
        late = max(late, last_cause.get(caused, -99) + second.spacing)
        first.place(plan, early)
        second.place(plan, late)
        last_cause[cleared] = early
        last_cause[caused] = late
        plan.access(late, offset, "write", regs.IRQ_STATUS, first.bit, err=0)

        read = late + (second.last + 2) // geo.PHASES + 1
        plan.access(read, 0, "read", regs.IRQ_STATUS)
        plan.access(read + 1, 0, "write", regs.IRQ_STATUS, 0xFF, err=0)
        plan.access(read + 1, 4, "read", regs.IRQ_STATUS, 0, 0)
        watch_irq(plan, range(block, read + 2))
        reads.append((cleared, caused, offset, late, read))
        block = read + 2
    return reads, block


def check_irq_reads(case, causes, reads, base):
    """Each read exact where the write completes before the window of the swept cause or
    after it, and the bit of another cause always set."""
    blocks = case.stim.blocks()
    summary = {}
    starts = case.model.timeline.block_start
    for cleared, caused, offset, late, block in reads:
        access = [access for access in blocks[base + block].apb
                  if not access.write and access.addr == regs.IRQ_STATUS][0]
        swept = [access for access in case.model.timeline.accesses
                 if access.write and access.addr == regs.IRQ_STATUS
                 and access.setup == starts[base + late] + offset]
        if len(swept) != 1:
            raise ModelError(f"the write of {causes[cleared].name} {offset} cycles after t(b) "
                             "does not start where it was placed")
        data = access.data
        exact = not isinstance(data, Masked)
        first, second = causes[cleared], causes[caused]
        bits = first.bit | second.bit
        if cleared != caused:
            expected = second.bit
        elif offset + 2 <= second.first:
            expected = second.bit
        elif offset + 2 > second.last:
            expected = 0
        else:
            expected = None
        if expected is not None:
            if not exact or data & bits != expected or data & ~bits & 0xFF:
                raise ModelError(f"write of {first.name} {offset} cycles after t(b) of a cause "
                                 f"of {second.name}: the read should give {expected:x}, not "
                                 f"{data:x}")
        elif exact:
            raise ModelError(f"write of {first.name} {offset} cycles after t(b) of a cause of "
                             f"{second.name} meets it, yet the read is pinned to {data:x}")
        key = f"{first.name} written, {second.name} raised"
        counts = summary.setdefault(key, [offset, offset, 0, 0])
        counts[1] = offset
        counts[2 if exact else 3] += 1
    for key, (low, high, exact, masked) in summary.items():
        case.notes.append(f"{key}: {exact + masked} writes set up {low} to {high} cycles after "
                          f"t(b), {exact} reads exact, {masked} with the bit open")
    case.notes.append(irq_note(case.model.monitor))


def irq_case_end(case, notes):
    case.stim.read(regs.IRQ_STATUS, 0, 0)
    case.stim.end(24)
    case.notes.extend(notes)


@test
def monitor_meet_irq_mon():
    gen = helpers()
    case = new_case("monitor_meet_irq_mon", 113)
    rng = case.rng
    settings = gen.menu_settings(rng)
    settings[regs.PLANE_CTRL] = 0b11 | 1 << 8 | 2 << 16
    case.start(settings)
    case.stim.write(regs.IRQ_STATUS, 0xFF)
    case.stim.read(regs.IRQ_STATUS, 0, 0)
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    menu = committed(settings)

    # self-check: plane 2 held low over the flags of a crossing with candidates, with quiet
    # crossings around it. Spy buffer: an immediate capture armed 16 slots ahead, which ends
    # with the last word of slot b.
    def selfcheck(plan, block):
        plan.raw[block] = rate_crossing(rng, menu, mon.SELFCHECK_COUNT)
        plan.at(block + 2, lambda slot: mon.force_flags(slot, 0, 2, 27))

    def spy(plan, block):
        plan.access(block - mon.SPY_SLOTS, 0, "write", mon.SPY_CTRL, spy_control(0, 1), err=0)

    causes = {
        "SELFCHECK": Cause("SELFCHECK", regs.IRQ_SELFCHECK, mon.RATE_FIRST, mon.RATE_LAST,
                           selfcheck),
        # the window is the model's, because the specification does not bound SPY_DONE
        "SPY_DONE": Cause("SPY_DONE", regs.IRQ_SPY_DONE, geo.PHASES - 1,
                          geo.PHASES - 1 + mon.SPY_SETTLE, spy, lead=mon.SPY_SLOTS,
                          spacing=mon.SPY_SLOTS + 2),
    }
    pairs = [("SELFCHECK", "SELFCHECK"), ("SPY_DONE", "SELFCHECK"), ("SPY_DONE", "SPY_DONE"),
             ("SELFCHECK", "SPY_DONE")]
    plan = Blocks(case)
    plan.fc[0] = 1
    reads, count = sweep_irq(case, plan, causes, irq_points(pairs, causes), start=1)
    base = len(case.stim.blocks())
    plan.emit(traffic.empty, count)
    stop(case, traffic.empty())
    irq_case_end(case, [f"PLANE_CTRL {settings[regs.PLANE_CTRL]:08x}, spy captures of the input "
                        "links from base 0, triggered at once"])
    case.run()
    check_irq_reads(case, causes, reads, base)
    case.notes.append(case.model.monitor.note())
    return case


def commit_request(plan, block):
    plan.access(block - 3, 0, "write", regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
    plan.fc[block] = plan.fc.get(block, 0) | 2


def control_causes():
    """COMMIT_DONE is set with the copy at t(b) + 1 and CZ_IGNORED with the crossing-zero
    at t(b) + 4, each within three cycles."""
    settle = 2
    return {
        "COMMIT_DONE": Cause("COMMIT_DONE", regs.IRQ_COMMIT_DONE, 1, 1 + settle, commit_request,
                             lead=3, spacing=6),
        "CZ_IGNORED": Cause("CZ_IGNORED", regs.IRQ_CZ_IGNORED, 4, 4 + settle,
                            crossing_zero_off_phase),
    }


@test
def monitor_meet_irq_ctl():
    case = new_case("monitor_meet_irq_ctl", 114)
    rng = case.rng
    case.start()
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    causes = control_causes()
    pairs = [("COMMIT_DONE", "COMMIT_DONE"), ("CZ_IGNORED", "COMMIT_DONE"),
             ("CZ_IGNORED", "CZ_IGNORED"), ("COMMIT_DONE", "CZ_IGNORED")]
    plan = Blocks(case)
    plan.fc[0] = 1
    reads, count = sweep_irq(case, plan, causes, irq_points(pairs, causes), start=1)
    base = len(case.stim.blocks())
    plan.emit(traffic.empty, count)
    stop(case, traffic.empty())
    irq_case_end(case, ["commits by a resync three slots after the request, crossing-zeros at "
                        "phase 4"])
    case.run()
    check_irq_reads(case, causes, reads, base)
    return case


@test
def monitor_meet_irq_ro():
    from .gen_readout import ReadoutCase, blocks, readout_value, stop_slot, waiting_blocks
    from .readout import COUNTERS, Ready

    case = ReadoutCase("monitor_meet_irq_ro", 115, Ready("always", 0, 0, scheduled=True))
    case.stim = mon.Stimulus()
    rng = case.rng
    case.start({regs.READOUT: readout_value(1, 1)})
    case.stim.write(regs.IRQ_STATUS, 0xFF)
    case.stim.read(regs.IRQ_STATUS, 0, 0)
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    capacity = 4 * geo.DERAND_EVENTS
    latency, window = (6, 3) if geo.CURRENT is geo.FULL else (4, 1)

    def accept(plan, block):
        plan.fc[block] = plan.fc.get(block, 0) | ACCEPT

    causes = {
        "WINDOW_ERROR": Cause("WINDOW_ERROR", regs.IRQ_WINDOW_ERROR, 1, 4, accept),
        "DERAND_OVERFLOW": Cause("DERAND_OVERFLOW", regs.IRQ_DERAND_OVERFLOW, 1, 4, accept),
        "CZ_IGNORED": control_causes()["CZ_IGNORED"],
    }
    plan = Blocks(case)
    plan.fc[0] = 1
    base = len(case.stim.blocks())

    # L 1, so every accept is a window error, with the stream free and drained by the start
    # of every point
    points = irq_points([("WINDOW_ERROR", "WINDOW_ERROR"), ("CZ_IGNORED", "WINDOW_ERROR")],
                        causes)
    reads, block = [], 1
    drained = []
    for point in points:
        drained.append(base + block)
        done, block = sweep_irq(case, plan, causes, [point], start=block)
        reads += done

    # the two readout causes against each other, still with L 1. Each point holds the stream
    # from a drained block and fills the derandomizer with window errors of one crossing, to
    # one short of full where WINDOW_ERROR comes first and to full where DERAND_OVERFLOW does.
    # In the second case the stream is released and drained again before the window error.
    holds = []

    def drained_accept(plan, block):
        holds[-1][1] = base + block - RELEASE_BLOCKS
        drained.append(base + block - 1)
        accept(plan, block)

    after_drop = {"DERAND_OVERFLOW": causes["DERAND_OVERFLOW"],
                  "WINDOW_ERROR": Cause("WINDOW_ERROR", regs.IRQ_WINDOW_ERROR, 1, 4,
                                        drained_accept, lead=RELEASE_BLOCKS)}
    cross = [(causes, point) for point in irq_points([("WINDOW_ERROR", "DERAND_OVERFLOW")],
                                                     causes)]
    cross += [(after_drop, point) for point in irq_points([("DERAND_OVERFLOW", "WINDOW_ERROR")],
                                                          causes)]
    first_cross = block
    for table, point in cross:
        drained.append(base + block)
        holds.append([base + block, None])
        fills = capacity - (point[0] == "WINDOW_ERROR")
        for number in range(fills):
            accept(plan, block + 1 + 3 * number)
        block += 3 * fills - 1
        plan.access(block, 0, "write", regs.IRQ_STATUS, 0xFF, err=0)
        plan.access(block, 4, "read", regs.IRQ_STATUS, 0, 0)
        done, block = sweep_irq(case, plan, table, [point], start=block + 1)
        reads += done
        if holds[-1][1] is None:
            holds[-1][1] = base + block
            block += RELEASE_BLOCKS
    watch_irq(plan, range(first_cross, block))

    # L and W that read a window, committed, then the stream held from a drained block and
    # filled with accepts three slots apart, so every later accept is dropped
    plan.access(block, 0, "write", regs.READOUT, readout_value(latency, window), err=0)
    plan.access(block, 3, "write", regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
    plan.fc[block + 2] = 2
    plan.access(block + 4, 0, "write", regs.IRQ_STATUS, 0xFF, err=0)
    plan.access(block + 4, 4, "read", regs.IRQ_STATUS, 0, 0)
    hold = block + 6
    drained.append(base + hold)
    fills = capacity // window
    for number in range(fills):
        accept(plan, hold + 3 * number)
    block = hold + 3 * fills
    points = irq_points([("DERAND_OVERFLOW", "DERAND_OVERFLOW"),
                         ("CZ_IGNORED", "DERAND_OVERFLOW")], causes)
    done, block = sweep_irq(case, plan, causes, points, start=block)
    reads += done
    plan.emit(traffic.empty, block)
    stop_slot(case, rng)
    ready = case.readout.ready
    ready.holds = tuple(tuple(pair) for pair in holds) + ((base + hold, blocks(case)),)
    waiting_blocks(case, 2, "waiting, stream released")
    case.stim.idle(case.drain_cycles([window] * fills, "always"))
    ready.drained = tuple(drained) + (blocks(case),)
    waiting_blocks(case, 2, "stream drained")

    # a dropped accept with a window error counts only as a drop
    for address in COUNTERS:
        case.stim.read(address)
    irq_case_end(case, [f"READOUT L 1 W 1 for the window errors, the stream held over "
                        f"{len(holds)} fills of {capacity - 1} or {capacity} window errors for "
                        f"the readout causes against each other, then L {latency} W {window} "
                        f"with the stream held from block {base + hold} and {fills} accepts "
                        "kept before the drops"])
    case.run()
    check_irq_reads(case, causes, reads, base)
    return case


# link selection against its slot start

@test
def monitor_meet_select():
    case = new_case("monitor_meet_select", 116)
    rng = case.rng

    # the pattern and the hot-tower window of monitor_meet_inject, with ENABLE set for the
    # test-pulse crossings throughout and the link selected or deselected by the swept write
    settings = {regs.SUM_THRESHOLD: 0x1FFF, regs.JET_SEED: 0x7FFF}
    case.start(settings)
    row = geo.HALO + int(rng.integers(0, geo.CORE))
    column = geo.HALO + int(rng.integers(0, geo.CORE))
    grid = traffic.empty()
    traffic.put(grid, row, column, 1)
    link = int(geo.TOWER_LINK[row, column])
    words = geo.pack_links(grid)[link]
    for word in range(8):
        case.stim.write(mon.pattern(word, link), int(words[word]))
    case.stim.write(mon.INJECT_CTRL, mon.INJECT_ENABLE)
    case.stim.write(mon.HOT_CTRL, 1 << 16 | HOT_WINDOW)
    select = mon.inject_select(link // 32)
    map_word, bit = tower_bit(row, column)
    case.notes.append(f"tower ({row}, {column}) on link {link}, HOT_MAP[{map_word}] bit {bit}")

    plan = Blocks(case)
    plan.fc[0] = 1
    points = [("select", offset) for offset in INJECT_OFFSETS]
    points += [("deselect", offset) for offset in INJECT_OFFSETS]
    swept = []
    for index, (kind, offset) in enumerate(points):
        first = HOT_WINDOW * index
        pulse = first + 3
        plan.fc[pulse] = plan.fc.get(pulse, 0) | TEST_PULSE
        if kind == "select":
            plan.access(pulse, offset, "write", select, 1 << link % 32, err=0)
            plan.access(pulse + 2, 0, "write", select, 0, err=0)
        else:
            plan.access(first + 1, 0, "write", select, 1 << link % 32, err=0)
            plan.access(pulse, offset, "write", select, 0, err=0)
        plan.access(first + HOT_WINDOW + 4, 0, "read", mon.hot_map(map_word))
        swept.append((kind, offset, pulse))
    base = len(case.stim.blocks())
    plan.emit(traffic.empty, HOT_WINDOW * len(points) + 5)
    stop(case, traffic.empty())
    case.stim.read(select)
    case.stim.write(mon.INJECT_CTRL, 0)
    case.stim.read(mon.hot_map(map_word))
    case.stim.end(24)

    early, late = run_both_orders(case)
    early_blocks, late_blocks = injected_blocks(early), injected_blocks(late)
    either = 0
    for kind, offset, pulse in swept:
        block = base + pulse
        outcome = {block in early_blocks, block in late_blocks}
        if offset <= INJECT_OFFSETS[0] + 1 and outcome != {kind == "select"}:
            raise ModelError(f"{kind} write {offset} cycles from t(N) should apply to crossing N")
        if offset >= INJECT_OFFSETS[-1] - 1 and outcome != {kind == "deselect"}:
            raise ModelError(f"{kind} write {offset} cycles from t(N) should leave crossing N "
                             "as it was")
        either += len(outcome) > 1
    others = (early_blocks | late_blocks) - {base + pulse for _, _, pulse in swept}
    if others:
        raise ModelError(f"blocks {sorted(others)} injected outside the swept crossings")
    case.notes.append(f"INJECT_SELECT: {len(points) // 2} selecting and {len(points) // 2} "
                      f"deselecting writes set up {INJECT_OFFSETS[0]} to {INJECT_OFFSETS[-1]} "
                      f"cycles after t(N) of a test-pulse crossing N, {either} of them may "
                      "complete on either side of t(N)")
    case.notes.append(case.model.monitor.note())
    return case
