import copy

import numpy as np

from . import geometry as geo
from . import monitor as mon
from . import regs
from . import traffic
from .chip import Model, ModelError
from .gen_meet import accesses
from .gen_monitor import helpers, new_case, stop
from .monitor import Masked
from .stim import DONT_CARE

WAITS_TESTS = {}

CROSSING_ZERO = 1
RESYNC = 2
ACCEPT = 4


def test(function):
    WAITS_TESTS[function.__name__] = function
    return function


def plain(value):
    """A read or pslverr expectation in a form that compares by value."""
    if isinstance(value, Masked):
        return ("masked", value.data, value.mask)
    return value


def keyed_runs(case, run):
    """Run the model once per wait count of the keyed accesses and give each access the
    expectation of every count of the key before it.

    Every access marked with a key is pinned to one wait count per run (at least the least
    count of its range). An access whose expectation differs between runs takes it from the
    last key at or before it, and the testbench picks the one of the wait states it sees. A
    last run with the keys at different counts checks that no access depends on an earlier
    key than that."""
    stims = []
    for count in range(1, mon.MAX_WAITS + 1):
        stimulus = copy.deepcopy(case.stim)
        for access in accesses(stimulus):
            if access.mark:
                access.waits = max(count, mon.min_waits(access.addr))
        stims.append((count, stimulus, run(stimulus)))
    mixed = copy.deepcopy(case.stim)
    marked = [access for access in accesses(mixed) if access.mark]
    for index, access in enumerate(marked):
        access.waits = max(mon.MAX_WAITS - index % mon.MAX_WAITS, mon.min_waits(access.addr))
    mixed_model = run(mixed)

    first = stims[0][2]
    models = [model for _, _, model in stims] + [mixed_model]
    for model in models[1:]:
        if model.obj_lines() != first.obj_lines():
            raise ModelError(f"{case.name}: the object frames depend on the wait states")
        readout = getattr(model, "readout", None)
        if readout is not None and stream_lines(readout) != stream_lines(first.readout):
            raise ModelError(f"{case.name}: the readout stream depends on the wait states")

    # throttle is checked only in the cycles in which every run gives it one level
    if getattr(first, "readout", None) is not None and first.readout.throttle is not None:
        levels = np.concatenate([model.readout.throttle[1] for model in models])
        first.readout.throttle = (first.readout.throttle[0], levels)

    keyed = fixed = 0
    key = None
    originals = list(accesses(case.stim))
    runs = [list(accesses(stimulus)) for _, stimulus, _ in stims]
    mixed_accesses = list(accesses(mixed))
    for index, access in enumerate(originals):
        if access.mark:
            key = index
        seen = {}
        for run_accesses in runs:
            other = run_accesses[index]
            waits = run_accesses[key].waits if key is not None else 0
            result = (None if other.write else other.data, other.err)
            if plain_pair(seen.setdefault(waits, result)) != plain_pair(result):
                raise ModelError(f"{case.name}: two runs with one wait count differ")
        if len({plain_pair(result) for result in seen.values()}) == 1:
            data, err = next(iter(seen.values()))
            if not access.write:
                access.data = data
            access.err = err
            fixed += 1
        elif key is None:
            raise ModelError(f"{case.name}: {regs.name(access.addr)} depends on the wait "
                             "states before any key")
        else:
            access.key = originals[key].mark
            access.by_waits = dict(seen)
            if not access.write:
                access.data = DONT_CARE
            access.err = DONT_CARE
            keyed += 1

        # the run with mixed counts must give what the key's own count gives
        other = mixed_accesses[index]
        waits = mixed_accesses[key].waits if key is not None else 0
        want = seen.get(waits, next(iter(seen.values())) if key is None else None)
        got = (None if other.write else other.data, other.err)
        if want is None or plain_pair(want) != plain_pair(got):
            raise ModelError(f"{case.name}: {regs.name(access.addr)} at cycle {other.access} "
                             "depends on an earlier key")

    for access, err in case.intents:
        if access.by_waits is None and access.err != err:
            raise ModelError(f"{case.name}: the write of {regs.name(access.addr)} was meant to "
                             f"give pslverr {err}, the model gives {access.err}")
    case.model = first
    case.notes.append(f"keyed accesses: {sum(bool(item.mark) for item in originals)} keys, "
                      f"{keyed} accesses checked by the wait states of their key, {fixed} the "
                      "same for every count")
    return first


def stream_lines(readout):
    """The readout lines of a run, without the throttle levels of a scheduled sink, which a
    watermark write may move."""
    lines = readout.lines()
    if readout.throttle is None:
        return lines
    return [line for line in lines if not line.startswith("throttle_cycles")]


def plain_pair(result):
    return plain(result[0]), plain(result[1])


def readout_runner(case):
    from .readout import Readout, ReadoutModel

    def run(stimulus):
        readout = Readout(copy.deepcopy(case.readout.ready))
        model = ReadoutModel(stimulus, readout, case.library).run()
        model.readout = readout
        return model
    return run


class Points:
    """Slot blocks planned ahead, with in-block accesses placed by their setup cycle."""

    def __init__(self, case):
        self.case = case
        self.fc = {}
        self.actions = {}
        self.keys = 0

    def access(self, block, setup, kind, address, data=0, keyed=False):
        """An access whose setup phase comes setup cycles after t(block)."""
        block, phase = block + setup // geo.PHASES, setup % geo.PHASES
        entry = {"kind": kind, "address": address, "data": data, "keyed": keyed}
        self.actions.setdefault(block, []).append((phase, entry))
        return entry

    def emit(self, count, raws=None):
        raws = iter(raws) if raws is not None else None
        for number in range(count):
            raw = next(raws) if raws is not None else None
            slot = self.case.slot(raw, fc=self.fc.get(number, 0))
            for phase, entry in sorted(self.actions.get(number, ()), key=lambda item: item[0]):
                if entry["kind"] == "write":
                    access = self.case.apb_write(slot, phase, entry["address"], entry["data"])
                else:
                    access = self.case.apb_read(slot, phase, entry["address"])
                if entry["keyed"]:
                    self.keys += 1
                    access.mark = self.keys
                entry["apb"] = access


# clearing writes of the event counters against the step of an accept

@test
def meet_readout_counts():
    from .gen_readout import ReadoutCase, readout_value
    from .readout import RO_ACCEPT_COUNT, RO_DROP_COUNT, RO_WINDOW_ERROR_COUNT, Ready

    capacity = 4 * geo.DERAND_EVENTS
    offsets = range(-9, 5)
    spacing = 4
    fill_gap = 3

    # the stream is held until every accept is made, so the derandomizer fills with window
    # errors of one crossing each and the accepts after that are dropped
    sweeps = [(RO_WINDOW_ERROR_COUNT, False), (RO_ACCEPT_COUNT, True), (RO_DROP_COUNT, True)]
    blocks = 2 + len(sweeps) * len(offsets) * spacing + capacity * fill_gap + 4
    gen = helpers()
    case = ReadoutCase("meet_readout_counts", 137, Ready("always", blocks, 0))
    settings = gen.menu_settings(case.rng)
    settings[regs.READOUT] = readout_value(1, 1)
    case.start(settings)
    case.stim.idle(4)

    plan = Points(case)
    plan.fc[0] = CROSSING_ZERO
    block = 2
    accepts = 0
    points = []
    for address, full in sweeps:
        # fill the derandomizer before the drop sweeps
        while full and accepts < capacity:
            plan.fc[block] = ACCEPT
            accepts += 1
            block += fill_gap
        for offset in offsets:
            plan.fc[block] = ACCEPT
            accepts += 1
            plan.access(block, offset, "write", address, keyed=True)
            read = plan.access(block + 1, 4, "read", address)
            points.append((address, offset, read))
            block += spacing
    if accepts <= capacity:
        raise ModelError("meet_readout_counts: no accept is dropped")
    plan.emit(blocks)
    case.close(accepts=(1,) * capacity)
    model = keyed_runs(case, readout_runner(case))
    case.readout = model.readout

    # each swept read shows the clear taken before the step or after it
    outcomes = {}
    for address, offset, read in points:
        values = {plain(data) for data, _ in (read["apb"].by_waits or {0: (read["apb"].data,
                                                                          None)}).values()}
        outcomes.setdefault(address, set()).update(values)
    for address, values in outcomes.items():
        if not {0, 1} <= values:
            raise ModelError(f"meet_readout_counts: the sweep of {regs.name(address)} misses "
                             "an outcome")
    case.notes.append(f"clears of RO_WINDOW_ERROR_COUNT, RO_ACCEPT_COUNT and RO_DROP_COUNT set "
                      f"up {offsets[0]} to {offsets[-1]} cycles from an accept at t(s), "
                      f"{accepts} accepts, {accepts - capacity} of them dropped")
    return case


# a commit request written again in the copy cycle of a commit made at the stop

@test
def meet_commit_stop():
    from .gen_meet_ctl import differs, seed_crossing, settings_of

    gen = helpers()
    case = new_case("meet_commit_stop", 138)
    rng = case.rng
    menu = gen.menu_settings(rng)
    menu[regs.JET_SEED] = 40
    case.start(menu)
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)

    # run: (how the commit reaches the stop, cycle after the stop in which the write completes)
    runs = [("pending", 1), ("pending", 2), ("deferred", 1), ("deferred", 2), ("pending", 0)]
    seeds = []
    for number, (kind, offset) in enumerate(runs):
        seed = 90 if number % 2 == 0 else 40
        seeds.append(seed)
        if kind == "pending":
            case.stim.write(regs.JET_SEED, seed)
            case.stim.idle(4)
        case.slot(seed_crossing(), fc=CROSSING_ZERO, comment=f"run {number}: crossing-zero")
        for index in range(4):
            slot = case.slot(gen.moderate(rng))
            if kind == "pending" and index == 1:
                case.apb_write(slot, 3, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
                case.apb_read(slot, 6, regs.CTRL, 1, 0)
        if kind == "pending":
            slot = case.slot(gen.moderate(rng), comment="restart, the request pending")
            case.apb_write(slot, 2, regs.CTRL, regs.CTRL_RESTART, err=0)
            drains = [case.idle_slot(comment=f"drain {index + 1}") for index in range(6)]
        else:
            slot = case.slot(gen.moderate(rng), comment="restart, a commit requested")
            case.apb_write(slot, 1, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
            case.apb_write(slot, 4, regs.CTRL, regs.CTRL_RESTART, err=0)
            slot = case.idle_slot(fc=RESYNC, comment="drain 1, resync commits")
            case.apb_write(slot, 3, regs.JET_SEED, seed, err=0)
            case.apb_write(slot, 5, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
            drains = [slot, case.idle_slot(fc=RESYNC, comment="drain 2, resync deferred to "
                                                             "the stop slot")]
            drains += [case.idle_slot(comment=f"drain {index + 3}") for index in range(4)]
            case.apb_read(drains[1], 5, regs.DEFER_COUNT)
        case.apb_read(drains[-1], 4, regs.STATUS)
        slot = case.idle_slot(comment=f"stop, COMMIT_REQUEST completing at stop + {offset}")
        if offset:
            case.apb_write(slot, offset - 1, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
        else:
            case.apb_write(drains[-1], 8, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
        case.apb_read(slot, 4, regs.CTRL, 0, 0)
        case.apb_read(slot, 7, regs.STATUS)
        case.stim.idle(4)
        for address in (regs.COMMIT_COUNT, regs.DEFER_COUNT, regs.CTRL, regs.STATUS):
            case.stim.read(address)
        case.stim.write(regs.COMMIT_COUNT, 0)
        case.stim.write(regs.DEFER_COUNT, 0)

    case.stim.write(regs.JET_SEED, 40)
    case.stim.idle(4)
    case.slot(seed_crossing(), fc=CROSSING_ZERO, comment="crossing-zero under the last commit")
    for _ in range(4):
        case.slot(gen.moderate(rng))
    case.finish(gen.moderate(rng), reads=(regs.COMMIT_COUNT, regs.STATUS, regs.JET_SEED))
    case.run()

    # crossing 0 of each next start under the seed that the run committed at the stop
    model = case.model
    firsts = [crossing for crossing in model.crossings if crossing.cz]
    for number, seed in enumerate(seeds):
        first = firsts[number + 1]
        if first.settings.jet_seed != seed:
            raise ModelError(f"meet_commit_stop: run {number} does not start under seed {seed}")
        other = {**menu, regs.JET_SEED: 130 - seed}
        if not differs(first, settings_of(other)):
            raise ModelError(f"meet_commit_stop: crossing 0 of run {number + 1} reads the same "
                             "under both seeds")
    counts = [access.data for access in case.stim.items
              if getattr(access, "addr", None) == regs.COMMIT_COUNT and not access.write]
    case.notes.append("COMMIT_REQUEST written to complete 1, 2 and 0 cycles after the stop of a "
                      "restart with a request pending, and 1 and 2 cycles after one with a "
                      f"commit deferred to the stop slot, COMMIT_COUNT read {counts}")
    case.notes.append(model.monitor.note())
    return case


# a PATTERN write completing around t(N) + 28 of the last injected crossing N

@test
def meet_pattern_hold():
    gen = helpers()
    case = new_case("meet_pattern_hold", 139)
    rng = case.rng
    case.start(gen.menu_settings(rng))
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)

    # one link injected with a fixed pattern, and the swept words on another that is never
    # selected, so the frames do not depend on which writes are taken
    selected, swept = (int(link) for link in rng.choice(geo.LINKS, 2, replace=False))
    for word in range(8):
        case.stim.write(mon.pattern(word, selected), int(rng.integers(0, 1 << 32)) & 0x03030303)
    case.stim.write(mon.inject_select(selected // 32), 1 << selected % 32)
    case.stim.idle(4)

    # a PATTERN write set up o cycles after t(N) completes in o + 3 to o + 8
    offsets = range(18, 29)
    spacing = 8
    plan = Points(case)
    plan.fc[0] = CROSSING_ZERO
    block = 2
    points = []
    for number, offset in enumerate(offsets):
        last = block + 2
        plan.access(block, 0, "write", mon.INJECT_CTRL, mon.INJECT_ENABLE | mon.INJECT_EVERY)
        plan.access(last, 0, "write", mon.INJECT_CTRL, 0)
        address = mon.pattern(number % 8, swept)
        value = 0x1111_1111 * (number % 15 + 1)
        write = plan.access(last, offset, "write", address, value, keyed=True)
        read = plan.access(last + 4, 2, "read", address)
        points.append((offset, write, read))
        block += spacing
    blocks = block + 2
    plan.emit(blocks, [gen.moderate(rng) for _ in range(blocks)])
    stop(case, gen.moderate(rng))
    case.stim.read(mon.INJECT_CTRL)
    case.stim.end(24)
    model = keyed_runs(case, lambda stimulus: Model(stimulus).run())

    injected = {crossing.block for crossing in model.crossings if crossing.injected.any()}
    if len(injected) != 2 * len(offsets):
        raise ModelError(f"meet_pattern_hold: {len(injected)} crossings injected")
    refusals = set()
    for _, write, _ in points:
        access = write["apb"]
        refusals.update(err for _, err in (access.by_waits or {0: (None, access.err)}).values())
    if refusals != {0, 1}:
        raise ModelError("meet_pattern_hold: the sweep misses an outcome")
    case.notes.append(f"PATTERN[w][{swept}] written {offsets[0]} to {offsets[-1]} cycles after "
                      f"the setup of t(N), the last crossing injected on link {selected}")
    case.notes.append(model.monitor.note())
    return case


# a HOT_CTRL write completing around the release of a crossing at t(N) + 20

@test
def meet_hot_release():
    from . import traffic
    from .gen_monitor import tower_bit

    case = new_case("meet_hot_release", 140)
    rng = case.rng
    case.start({regs.SUM_THRESHOLD: 0x1FFF, regs.JET_SEED: 0x7FFF})
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    row = geo.HALO + int(rng.integers(0, geo.CORE))
    column = geo.HALO + int(rng.integers(0, geo.CORE))
    active = traffic.empty()
    traffic.put(active, row, column, 1)
    map_word, bit = tower_bit(row, column)
    case.stim.write(mon.HOT_CTRL, 3 << 16)
    case.stim.idle(4)

    # A window of three crossings with threshold 3 from the write: with crossings N to N + 2
    # active, the tower is hot only when N is counted in it. Later updates clear the map, and a
    # write of window 0 between releases and updates ends the point.
    offsets = range(10, 22)
    spacing = 11
    plan = Points(case)
    plan.fc[0] = CROSSING_ZERO
    raws = {}
    block = 2
    points = []
    for offset in offsets:
        for index in range(3):
            raws[block + index] = active
        write = plan.access(block, offset, "write", mon.HOT_CTRL, 3 << 16 | 3, keyed=True)
        read = plan.access(block + 5, 3, "read", mon.hot_map(map_word))
        plan.access(block + 9, 2, "write", mon.HOT_CTRL, 3 << 16)
        points.append((offset, write, read))
        block += spacing
    blocks = block + 2
    plan.emit(blocks, (raws.get(number, traffic.empty()) for number in range(blocks)))
    stop(case, traffic.empty())
    case.stim.read(mon.hot_map(map_word))
    case.stim.read(mon.HOT_CTRL)
    case.stim.end(24)
    model = keyed_runs(case, lambda stimulus: Model(stimulus).run())

    seen = set()
    for _, _, read in points:
        for data, _ in (read["apb"].by_waits or {0: (read["apb"].data, 0)}).values():
            seen.add(plain(data))
    if not {1 << bit, 0} <= seen:
        raise ModelError("meet_hot_release: the sweep misses an outcome")
    case.notes.append(f"HOT_CTRL written {offsets[0]} to {offsets[-1]} cycles after the setup "
                      f"of t(N), tower ({row}, {column}) active in N to N + 2, HOT_MAP[{map_word}] "
                      f"bit {bit}")
    case.notes.append(model.monitor.note())
    return case


# STATUS read in the cycles in which its bits may take either value

# bits of STATUS that each change of the model may leave open, by its reason
STATUS_OPEN = {"slot starts": 0x07, "draining starts": 0x07, "slot stops": 0x17,
               "commit": 0x08, "commit deferred": 0x10, "epoch flips": 0x30}


@test
def meet_status():
    from .gen_meet_ctl import Sweep, Swept

    gen = helpers()
    case = new_case("meet_status", 141)
    case.start(gen.menu_settings(case.rng))
    plan = Sweep(case)

    def reads(block, offsets, parity):
        for offset in offsets:
            plan.access(block, offset + parity, "read", regs.STATUS, swept=True)

    block = 1
    for parity in (0, 1):
        # start, a resync commit, a deferred one, a restart and its stop, a commit while waiting
        plan.fc[block] = CROSSING_ZERO
        reads(block, (-2, 0, 2), parity)
        plan.access(block + 2, 3, "write", regs.CTRL, regs.CTRL_COMMIT_REQUEST)
        plan.fc[block + 3] = RESYNC
        reads(block + 3, range(-1, 12, 2), parity)
        plan.access(block + 5, 3, "write", regs.CTRL, regs.CTRL_COMMIT_REQUEST)
        plan.fc[block + 6] = RESYNC
        reads(block + 6, (-2, 0, 2, 4), parity)
        reads(block + 9, range(-1, 12, 2), parity)
        plan.access(block + 11, 3, "write", regs.CTRL, regs.CTRL_RESTART)
        reads(block + 12, (-2, 0, 2), parity)
        reads(block + 18, (-2, 0, 2), parity)
        plan.access(block + 19, 3, "write", regs.CTRL, regs.CTRL_COMMIT_REQUEST)
        reads(block + 19, (5, 7), parity)
        block += 21
    plan.emit(block + 1)
    case.finish(reads=(regs.STATUS, regs.COMMIT_COUNT, regs.DEFER_COUNT))

    # the model gives every swept read its own value, and the windows take out the open bits
    for entry in plan.planned:
        if entry["swept"]:
            entry["apb"].data = None
    model = Swept(case.stim, plan.swept()).run()
    case.model = model
    for access, err in case.intents:
        if access.err != err:
            raise ModelError(f"meet_status: pslverr of {regs.name(access.addr)} at cycle "
                             f"{access.access}")
    windows = [(first, last, STATUS_OPEN[reason])
               for address, first, last, reason in model.control.windows
               if address == regs.STATUS]
    pinned = open_reads = 0
    for entry in plan.planned:
        apb = entry["apb"]
        if apb.access != model.timeline.block_start[plan.first + entry["block"]] + \
                entry["phase"] + 1:
            raise ModelError(f"meet_status: the access in block {entry['block']} does not "
                             "complete where the sweep puts it")
        if not entry["swept"]:
            continue
        mask = 0xFFFF_FFFF
        for first, last, bits in windows:
            if first <= apb.access < last:
                mask &= ~bits
        value = apb.data
        if mask == 0xFFFF_FFFF:
            pinned += 1
        else:
            apb.data = Masked({0})
            apb.data.mask, apb.data.data = mask, value & mask
            open_reads += 1
    case.notes.append(f"STATUS read across a start, a resync commit, a deferral, a deferred "
                      f"commit, a drain start, a stop and a commit while waiting: {pinned} "
                      f"reads exact, {open_reads} checked on the bits outside their windows")
    return case


# clearing writes of RO_THROTTLE_COUNT and RO_WATERMARK writes against a slot start with
# throttle high, the stream held all along except in ready pulses

def pulse_runner(case):
    from .gen_cycle import HeldModel, PulseReadout

    def run(stimulus):
        readout = PulseReadout(copy.deepcopy(case.readout.ready))
        model = HeldModel(stimulus, readout, case.library).run()
        model.readout = readout
        return model
    return run


def pulse_plan(name, seed, high, low, base):
    """The marks set and the slot started, with base one-beat events accepted in the first
    blocks of the plan. Gives the case, the plan and its first free block."""
    from .gen_cycle import marks, pulse_case
    from .gen_readout import readout_value
    from .readout import RO_WATERMARK

    # L 1 puts every window in error, so each event is one beat and counts one crossing
    case = pulse_case(name, seed, {regs.READOUT: readout_value(1, 1)})
    case.stim.write(RO_WATERMARK, marks(high, low))
    case.stim.read(RO_WATERMARK, marks(high, low), 0)
    case.stim.idle(4)
    plan = Points(case)
    plan.fc[0] = CROSSING_ZERO
    for number in range(base):
        plan.fc[2 + 3 * number] = ACCEPT
    return case, plan, 3 * base + 2


def pulse_run(case, plan, count, pulses):
    """The planned blocks with a ready pulse at each (block, phase), a stop, reads while the
    slot waits, and the keyed runs of the model."""
    from .gen_cycle import pulse_at
    from .gen_readout import blocks, stop_slot, waiting_blocks
    from .readout import RO_OCCUPANCY, RO_THROTTLE_COUNT, RO_WATERMARK

    first = blocks(case)
    plan.emit(count, (traffic.noise(case.rng, traffic.empty(), 0.02, top=3)
                      for _ in range(count)))
    for block, phase in pulses:
        pulse_at(case, first + block, phase)
    stop_slot(case, case.rng)

    # the events still held leave in pulses while the slot waits
    accepts = sum(fc == ACCEPT for fc in plan.fc.values())
    for number in range(accepts - len(pulses)):
        waiting_blocks(case, 1)
        pulse_at(case, blocks(case) - 1, 3 + number % 5)
    waiting_blocks(case, 2)
    case.readout.ready.holds = ((0, blocks(case)),)
    for address in (RO_OCCUPANCY, RO_THROTTLE_COUNT, RO_WATERMARK):
        case.stim.read(address)
    case.stim.end(24)
    model = keyed_runs(case, pulse_runner(case))
    case.readout = model.readout
    if model.readout.schedule.taken != accepts:
        raise ModelError(f"{case.name}: {model.readout.schedule.taken} of {accepts} pulses "
                         "send an event")
    return model


def outcomes(read):
    """Every expectation of a read over the wait counts of its key."""
    if read.by_waits is None:
        return {plain(read.data)}
    return {plain(data) for data, _ in read.by_waits.values()}


def check_meets(name, points, setup, value):
    """With every count w, the read after the write set up at setup(w) cycles from t(k) gives
    value."""
    reads = dict(points)
    for waits in range(1, mon.MAX_WAITS + 1):
        read = reads[setup(waits)]["apb"]
        data = read.by_waits[waits][0] if read.by_waits else read.data
        if data != value:
            raise ModelError(f"{name}: the read after the write completing in the meet cycle "
                             f"with {waits} wait states gives {data}, not {value}")


@test
def meet_throttle_clear():
    from .readout import RO_THROTTLE_COUNT

    # H base + 1 and Lw base: each accept takes throttle high and the pulse of the next block
    # takes it low again, so one slot start k of each point has it high
    base = 2
    case, plan, block = pulse_plan("meet_throttle_clear", 142, base + 1, base, base)
    offsets = range(-9, 6)
    spacing = 4
    pulses = []
    points = []
    for offset in offsets:
        plan.fc[block] = ACCEPT
        meet = block + 1
        pulses.append((meet, 3))
        plan.access(meet, offset, "write", RO_THROTTLE_COUNT, keyed=True)
        read = plan.access(meet + 1, 5, "read", RO_THROTTLE_COUNT)
        points.append((offset, read))
        block += spacing
    model = pulse_run(case, plan, block + 2, pulses)

    # a clear completing at t(k) + 1 or earlier keeps the count of slot k, one after t(k) + 5
    # takes it, and one in between may do either
    check_meets(case.name, points, lambda waits: -waits, 1)
    readout = model.readout
    starts = model.timeline.block_start
    kept = taken = either = 0
    for _, read in points:
        seen = outcomes(read["apb"])
        kept += 1 in seen
        taken += 0 in seen
        either += any(isinstance(value, tuple) for value in seen)
    if not (kept and taken and either):
        raise ModelError("meet_throttle_clear: the sweep misses an outcome")
    high = sum(readout.pinned(start) == 1 for start in starts)
    case.notes.append(f"RO_THROTTLE_COUNT cleared {offsets[0]} to {offsets[-1]} cycles from the "
                      f"setup of t(k) of a slot k with throttle high, marks H {base + 1} and Lw "
                      f"{base}, {high} slot starts with throttle high, reads giving 1 for "
                      f"{kept}, 0 for {taken} and either for {either} sweep points")
    return case


@test
def meet_watermark():
    from .gen_cycle import marks
    from .readout import RO_THROTTLE_COUNT, RO_WATERMARK

    # Each point holds one event more than the next. Its write lowers the marks to H at the
    # occupancy, so throttle rises, and the pulse of the next block sends one event, so it
    # falls again under the new Lw. The write is swept so that with any count it completes
    # three, two and one cycles before t(k).
    offsets = range(-12, -1)
    spacing = 5
    held = len(offsets)
    case, plan, block = pulse_plan("meet_watermark", 143, held + 1, held, held)
    pulses = []
    points = []
    for number, offset in enumerate(offsets):
        occupancy = held - number
        meet = block + 2
        plan.access(meet, offset, "write", RO_WATERMARK, marks(occupancy, occupancy - 1),
                    keyed=True)
        pulses.append((meet + 1, 2))
        read = plan.access(meet + 1, 4, "read", RO_THROTTLE_COUNT)
        plan.access(meet + 2, 4, "write", RO_THROTTLE_COUNT, keyed=True)
        points.append((offset, read))
        block += spacing
    pulse_run(case, plan, block + 2, pulses)

    # slot k + 1 is always counted, and slot k when the marks apply by t(k) - 1
    check_meets(case.name, points, lambda waits: -4 - waits, 2)
    check_meets(case.name, points, lambda waits: -2 - waits, 1)
    either = ("masked", 0, 0xFFFF_FFFC)
    counts = {}
    for _, read in points:
        for value in outcomes(read["apb"]):
            counts[value] = counts.get(value, 0) + 1
    if set(counts) != {1, 2, either}:
        raise ModelError(f"meet_watermark: the reads give {sorted(map(str, counts))}")
    case.notes.append(f"RO_WATERMARK written {offsets[0]} to {offsets[-1]} cycles from the "
                      f"setup of t(k), H lowered to the occupancy of {held} down to 1, "
                      f"RO_THROTTLE_COUNT read after slot k + 1 giving 2 at {counts[2]} sweep "
                      f"points, 1 at {counts[1]} and either at {counts[either]} for some count")
    return case


# clearing writes of the monitoring counters and SELFCHECK_STATUS in the first cycle of the
# window of a step

@test
def meet_monitor_first():
    from .gen_monitor import Blocks, check_steps, counter_sweeps

    gen = helpers()
    case = new_case("meet_monitor_first", 144)
    rng = case.rng
    menu = gen.menu_settings(rng)
    case.start(menu)
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    plan = Blocks(case, keyed=True)
    steps = []
    counter_sweeps(case, gen, menu, plan, steps)
    case.stim.end(24)
    model = keyed_runs(case, lambda stimulus: Model(stimulus).run())
    check_steps(case, steps)

    # every swept register must read 0 after some clear and the step alone after another
    values = {}
    for access in accesses(case.stim):
        if not access.write and access.by_waits and not access.blocking:
            values.setdefault(access.addr, set()).update(
                plain(data) for data, _ in access.by_waits.values())
    missed = [mon.name(address) for address, seen in values.items()
              if 0 not in seen or not any(isinstance(value, int) and value for value in seen)]
    if len(values) != 7 or missed:
        raise ModelError(f"meet_monitor_first: {len(values)} registers swept, the sweeps of "
                         f"{', '.join(missed) or 'none'} miss an outcome")
    # and with the count that puts the clear in the first cycle of the window, the step
    writes = [access for access in model.timeline.accesses if access.mark]
    reads = {}
    mark = None
    for access in accesses(case.stim):
        if access.mark:
            mark = access
        elif mark is not None and not access.write and access.addr == mark.addr:
            reads[mark.mark] = access
            mark = None
    pinned = 0
    for (register, block, _), write in zip(steps, writes):
        first = mon.LINK_FIRST if register < mon.eg_rate(1) else mon.RATE_FIRST
        waits = model.timeline.block_start[block] + first - write.setup - 1
        read = reads.get(write.mark)
        if not 1 <= waits <= mon.MAX_WAITS:
            continue
        data = read.by_waits[waits][0] if read is not None and read.by_waits else (
            read.data if read is not None else None)
        if not isinstance(data, int) or not data:
            raise ModelError(f"meet_monitor_first: the clear of {mon.name(register)} in the "
                             f"first cycle of the window of block {block} is not pinned down")
        pinned += 1
    if pinned != mon.MAX_WAITS * len(values):
        raise ModelError(f"meet_monitor_first: {pinned} clears meet the first cycle")
    case.notes.append("the clearing writes of monitor_meet for the link counters, the rate "
                      "counters, SELFCHECK_COUNT and SELFCHECK_STATUS, each keyed, so that with "
                      "every count one completes in the first cycle of the window of the step")
    case.notes.append(model.monitor.note())
    return case
