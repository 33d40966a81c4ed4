import copy
from dataclasses import dataclass

from . import geometry as geo
from . import monitor as mon
from . import regs
from . import traffic
from .case import Case
from .chip import OPEN_READOUT, Control, ModelError, expect
from .stim import DONT_CARE
from .readout import (ACCEPT_SETTLE, RO_ACCEPT_COUNT, RO_DROP_COUNT, RO_OCCUPANCY,
                      RO_THROTTLE_COUNT, RO_WATERMARK, RO_WINDOW_ERROR_COUNT, Held, Readout,
                      ReadoutModel, Ready, Schedule, expect_read)

CYCLE_TESTS = {}

RESYNC = 2
ACCEPT = 4


def test(function):
    CYCLE_TESTS[function.__name__] = function
    return function


# commits made in the cycle after a drained stop

# offsets from the copy cycle of the IRQ_STATUS read of each stop, and per kind of commit
STOP_READS = {"pending": range(-3, 5), "deferred": range(-3, 5), "requested": range(1, 5)}


def place_read(case, blocks, offset, address):
    """A control read completing offset cycles after the copy, which is one cycle after the
    start of the stop block, the last of `blocks`."""
    if offset >= 0:
        slot, phase = blocks[-1], offset
    else:
        slot, phase = blocks[-2], geo.PHASES + offset
    access = case.apb_read(slot, phase, address)
    access.wanted = offset
    return access


@test
def restart_stop_irq():
    from . import gen

    case = Case("restart_stop_irq", 126)
    case.stim = mon.Stimulus()
    rng = case.rng
    case.start({regs.JET_SEED: 48})
    case.stim.write(regs.IRQ_ENABLE, regs.IRQ_COMMIT_DONE)
    case.stim.write(regs.IRQ_STATUS, 0xFF)
    case.stim.read(regs.IRQ_STATUS, 0, 0)
    stops = []
    jet_seed = 48

    for kind, offsets in STOP_READS.items():
        for offset in offsets:
            jet_seed += 1
            case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
            for number in range(5):
                slot = case.slot(gen.moderate(rng), fc=1 if number == 0 else 0,
                                 comment="crossing-zero" if number == 0 else "")
            case.apb_write(slot, 2, regs.CTRL, regs.CTRL_RESTART, err=0)
            if kind == "deferred":
                case.apb_write(slot, 5, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
            drains = []
            for number in range(1, 7):
                fc = RESYNC if kind == "deferred" and number <= 2 else 0
                drains.append(case.idle_slot(fc=fc, comment=f"drain {number}"))

            if kind == "pending":
                case.apb_write(drains[1], 1, regs.JET_SEED, jet_seed, err=0)
                case.apb_write(drains[1], 3, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
            elif kind == "deferred":
                # the resync of drain 1 commits at once, the one of drain 2 defers to the stop
                # slot, and the bit the first commit sets is cleared before the stop
                case.apb_write(drains[0], 3, regs.JET_SEED, jet_seed, err=0)
                case.apb_write(drains[0], 5, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
                case.apb_write(drains[2], 0, regs.IRQ_STATUS, regs.IRQ_COMMIT_DONE, err=0)
            else:
                case.apb_write(drains[2], 1, regs.JET_SEED, jet_seed, err=0)
                case.apb_write(drains[5], 8, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
            stop = case.idle_slot(comment=f"stop, commit {kind}")
            blocks = drains + [stop]
            irq_read = place_read(case, blocks, offset, regs.IRQ_STATUS)
            ctrl_read = place_read(case, blocks, offset + 2, regs.CTRL)
            after = [case.idle_slot(comment="waiting") for _ in range(2)]
            for slot in drains[3:] + [stop] + after:
                for phase in range(geo.PHASES):
                    mon.check_irq(slot, phase, optional=True)
            stops.append((stop, irq_read, ctrl_read))
            case.stim.read(regs.JET_SEED, jet_seed, 0)
            case.stim.read(regs.COMMIT_COUNT)
            case.stim.write(regs.IRQ_STATUS, regs.IRQ_COMMIT_DONE)
            case.stim.read(regs.IRQ_STATUS, 0, 0)

    slot = case.slot(gen.moderate(rng), fc=1, comment="crossing-zero")
    case.slot(gen.moderate(rng))
    case.finish(gen.moderate(rng), reads=(regs.STATUS, regs.COMMIT_COUNT, regs.REFUSED_COUNT,
                                          regs.IRQ_STATUS))
    case.run()
    check_stops(case, stops)
    return case


def check_stops(case, stops):
    """Every read completes where it was meant to, and irq is pinned down from the cycle
    before the copy back and from six cycles after it on."""
    model = case.model
    starts = model.timeline.block_start
    copies = sorted(first for bits, first, _ in model.control.irq_causes
                    if bits & regs.IRQ_COMMIT_DONE)
    checks = {start + check[0]: check for start, slot in zip(starts, model.stimulus.blocks())
              for check in getattr(slot, "irq_checks", ())}
    pinned = 0
    for stop, irq_read, ctrl_read in stops:
        block = model.stimulus.blocks().index(stop)
        copied = starts[block] + 1
        if copied not in copies:
            raise ModelError(f"{case.name}: no copy in the cycle after the stop of block "
                             f"{block}")
        for access in (irq_read, ctrl_read):
            if access.access - copied != access.wanted:
                raise ModelError(f"{case.name}: the read of {regs.name(access.addr)} at the "
                                 f"stop of block {block} completes {access.access - copied} "
                                 f"cycles after the copy, not {access.wanted}")
        for cycle in range(starts[block] - 2 * geo.PHASES, starts[block] + 3 * geo.PHASES):
            check = checks.get(cycle)
            if check is None:
                continue
            want = 0 if cycle < copied else 1 if cycle > copied + 2 + mon.IRQ_LAG else None
            if check[1] != want:
                raise ModelError(f"{case.name}: irq at cycle {cycle}, {cycle - copied} after the "
                                 f"copy of block {block}, is {check[1]}, not {want}")
            pinned += want is not None
    case.notes.append(f"{len(stops)} drained stops with a commit copied in the next cycle "
                      f"({', '.join(f'{len(offsets)} {kind}' for kind, offsets in STOP_READS.items())}), "
                      f"IRQ_STATUS read from {min(min(o) for o in STOP_READS.values())} to "
                      f"{max(max(o) for o in STOP_READS.values())} cycles after the copy and "
                      f"CTRL two cycles later, irq checked in {pinned} cycles around the stops")
    case.notes.append(f"irq: {model.monitor.irq_pins['pinned']} cycles pinned down, "
                      f"{model.monitor.irq_pins['open']} open")


# a held stream released one beat at a time

@dataclass
class PulseReady(Ready):
    """A scheduled sink that is also ready in single block cycles inside its holds, each
    given as PHASES * block + phase, where the testbench requires a beat to be taken."""
    pulses: tuple = ()


class PulseSchedule(Schedule):
    """An event whose beats all leave in pulses, with no other free cycle since the beat
    before, leaves exactly in the cycle after its last beat at both bounds."""

    def __init__(self, ready, timeline):
        super().__init__(ready, timeline)
        starts = timeline.block_start
        self.pulses = {starts[index // geo.PHASES] + index % geo.PHASES for index in ready.pulses}
        self.taken = 0

    def free(self, cycle):
        return cycle in self.pulses or super().free(cycle)

    def place(self, accept, size, error, window, beats=None, counted=True):
        first = max(self.sink, accept + 1)
        held = super().place(accept, size, error, window, beats, counted)
        last = held.release[0] - 1
        if not counted or last not in self.pulses:
            return held
        if any(self.free(cycle) and cycle not in self.pulses for cycle in range(first, last)):
            return held
        self.taken += sum(cycle in self.pulses for cycle in range(first, last + 1))
        cut = min((start for start in self.resets if start > accept), default=None)
        open_at_reset = cut is not None and held.release[0] > cut
        return Held(held.accept, held.size, (held.release[0], held.release[0]), open_at_reset)


class PulseReadout(Readout):
    """The readout with ready pulses, and RO_OCCUPANCY and RO_THROTTLE_COUNT also read in slot
    blocks, where each read must give one value over every cycle in which it can complete."""

    def bind(self, control, timeline):
        super().bind(control, timeline)
        self.schedule = PulseSchedule(self.ready, timeline)
        self.in_block = []

    def lines(self):
        lines = super().lines()
        return lines + [f"ready_pulse {index}" for index in self.ready.pulses]

    def fill_late_reads(self):
        # blocking reads too, with the checks of the in-block reads
        occupancy = self.throttle[0]
        phases = [slot.cycle for slot in self.control.slots]
        reads = {access.access: access for access in self.timeline.accesses
                 if not access.write}
        for cycle, address in self.late_reads:
            access = reads[cycle]
            access.latest = max(access.latest, cycle)
            self.in_block.append(access)
        for access in self.in_block:
            first, last = access.access, access.latest
            name = regs.name(access.addr)
            if access.addr == RO_OCCUPANCY:
                span = occupancy[:, first - 2:last + 1]
                if (span != span[0, 0]).any():
                    raise ModelError(f"cycle {first}: the read of RO_OCCUPANCY may give "
                                     f"{span.min()} to {span.max()} crossings")
                expect_read(access, int(span[0, 0]))
                continue
            counted = self.throttle_counted(phases, first, last)
            value = self.throttle_value(first, counted)
            recent = [level != 0 for phase, level, _ in counted if phase > first - ACCEPT_SETTLE]
            if any(recent) and getattr(access, "optional", False):
                access.data = DONT_CARE
                continue
            if any(recent):
                raise ModelError(f"cycle {first}: the read of {name} may meet a step of the "
                                 "count")
            expect_read(access, value)


class HeldControl(Control):
    def apb(self, cycle, access, pending):
        address = access.addr & 0xFFFC
        if address in OPEN_READOUT and not access.write and access.latest > access.access:
            if not self.readout.trial:
                self.checks.append((cycle, address, access))
                self.readout.in_block.append(access)
                expect(access, None, 0)
            return
        super().apb(cycle, access, pending)


class HeldModel(ReadoutModel):
    def __init__(self, stimulus, readout, library=None):
        super().__init__(stimulus, readout, library)
        self.control = HeldControl(self.timeline)
        self.control.readout = readout
        readout.bind(self.control, self.timeline)

    def event_beats(self):
        trial = Readout()
        trial.trial = True
        model = HeldModel(copy.deepcopy(self.stimulus), trial, self.library)
        model.run()
        return {event.cycle: len(event.beats) for event in trial.events}


def pulse_case(name, seed, settings):
    from .gen_readout import ReadoutCase

    class PulseCase(ReadoutCase):
        def run(self):
            self.model = HeldModel(self.stim, self.readout, self.library).run()
            for access, err in self.intents:
                if access.err != err:
                    raise ModelError(f"{self.name}: the write of {regs.name(access.addr)} at "
                                     f"cycle {access.access} was meant to give pslverr {err}, "
                                     f"the model gives {access.err}")
            return self.model

    case = PulseCase(name, seed, PulseReady("always", 0, 0, scheduled=True))
    case.readout = PulseReadout(case.readout.ready)
    case.start(settings)
    case.skew = case.rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    return case


def quiet_slot(case, fc=0, comment=""):
    raw = traffic.noise(case.rng, traffic.empty(), 0.02, top=3)
    return case.slot(raw, fc=fc, comment=comment)


def pulse_at(case, block, phase):
    ready = case.readout.ready
    ready.pulses = ready.pulses + (geo.PHASES * block + phase,)


@test
def readout_release_edge():
    from .gen_readout import READ_BACK, blocks, readout_value, release, stop_slot

    # L 1 puts every window in error, so every event is one beat and one crossing, and a
    # pulse of tready sends exactly one event
    capacity = 4 * geo.DERAND_EVENTS
    case = pulse_case("readout_release_edge", 127, {regs.READOUT: readout_value(1, 1)})
    ready = case.readout.ready
    accepts = []
    count = 0

    def crossing(fc=0, comment=""):
        nonlocal count
        slot = quiet_slot(case, fc=fc | (1 if count == 0 else 0),
                          comment=comment or ("crossing-zero" if count == 0 else ""))
        if fc & ACCEPT:
            accepts.append((blocks(case) - 1, comment))
        count += 1
        return slot

    # the derandomizer filled with the stream held from the start
    for number in range(3 * capacity + 3):
        crossing(ACCEPT if number % 3 == 0 and number else 0)
    for _ in range(6):
        crossing()

    # one event sent by a pulse two cycles or one cycle before an accept, in its cycle or one
    # cycle after it, each with the derandomizer full before the pulse
    edges = [(-1, True), (0, False), (1, False), (-2, True), (-1, True), (0, False)]
    for offset, kept in edges:
        block = blocks(case) + 1
        pulse_at(case, block - 1 if offset < 0 else block, offset % geo.PHASES)
        crossing()
        crossing(ACCEPT, comment=f"accept, pulse {offset:+d}, {'kept' if kept else 'dropped'}")
        crossing()
        if not kept:
            # the occupancy is one short of full after the pulse, and this accept fills it
            crossing()
            crossing(ACCEPT, comment="accept, fills the place left")
        for _ in range(3):
            crossing()
    stop_slot(case, case.rng)
    release(case, [1] * len(accepts), "waiting, stream released")
    for address in READ_BACK:
        case.stim.read(address)
    case.stim.end(24)
    case.run()

    # each edge accept kept or dropped as meant
    events = case.readout.events
    by_block = {case.model.timeline.block_start.index(event.cycle): event for event in events}
    for block, comment in accepts:
        event = by_block[block]
        wanted = "dropped" in comment
        if event.dropped != wanted:
            raise ModelError(f"{case.name}: the accept of block {block} ({comment}) is "
                             f"{'dropped' if event.dropped else 'kept'}")
    if case.readout.schedule.taken != len(ready.pulses):
        raise ModelError(f"{case.name}: {case.readout.schedule.taken} of {len(ready.pulses)} "
                         "pulses send an event")
    drops = sum(event.dropped for event in events)
    case.notes.append(f"{capacity} window errors of one beat held, then {len(edges)} events "
                      f"sent by a single ready cycle from two cycles before to one cycle after "
                      f"an accept with the derandomizer full, {drops} accepts dropped")
    return case


# copy start after slots that carried no crossing

def copy_witnesses(case, alternative=4):
    """Follow the copy sequence of one run from reset with its own start of t(s) + 3 and with
    t(s) + `alternative`, along every path of drops at once. An event met in a state where
    every path that reaches it loses other records with the other start is a witness, and
    the paths on which no witness is met are counted."""
    from .readout import COPY_START, CopySequence

    readout = case.readout
    run = len(readout.reset_starts)
    events = [event for event in readout.events if event.reset == run]
    sequence = CopySequence(case.model.control.slots, readout.reset_starts, run)
    number = {}
    states = {0}
    pairs = {(0, 0)}
    witnesses = {}
    for event in events:
        if event.dropped or event.error:
            continue
        reached = set()
        entries = []
        for state in sorted(states):
            start = sequence.free(max(state, event.cycle + COPY_START))
            after, lost = sequence.copy(start, event)
            reached.add(after)
            if event.may_drop:
                reached.add(start)
            for key in (state, start, after):
                number.setdefault(key, len(number))
            entries.append((number[state], number[after],
                            number[start] if event.may_drop else None, lost))
        if entries != event.copy:
            raise ModelError(f"{case.name}: the copy states of event {event.number} differ "
                             "from those of the model")
        states = reached

        differ = {}
        following = set()
        for own, other in pairs:
            start = sequence.free(max(own, event.cycle + COPY_START))
            start_other = sequence.free(max(other, event.cycle + alternative))
            after, lost = sequence.copy(start, event)
            after_other, lost_other = sequence.copy(start_other, event)
            key = number[own]
            differ[key] = differ.get(key, True) and lost != lost_other
            if lost == lost_other:
                following.add((after, after_other))
            if event.may_drop:
                following.add((start, start_other))
        found = sorted(key for key, value in differ.items() if value)
        if found:
            witnesses[event.number] = found
        pairs = following
    return witnesses, len(pairs)


class WitnessReadout(Readout):
    """A readout whose event lines name the copy states in which the event, kept, tells the
    copy start of the specification from another one."""

    witnesses = {}

    def lines(self):
        lines = []
        run = len(self.reset_starts)
        for line in super().lines():
            lines.append(line)
            words = line.split()
            if words[0] == "event" and int(words[1]) == run:
                number = int(words[2], 16) & 0xFF_FFFF
                lines += [f"witness {state}" for state in self.witnesses.get(number, ())]
        return lines


@test
def readout_copy_start():
    from .gen_readout import lossy_close, lossy_slot, lossy_case, readout_value, waiting_blocks

    if geo.CURRENT is not geo.FULL:
        raise ModelError("readout_copy_start needs the full build, because with U = 4 the "
                         "reduced build loses no record")
    latency, window = 480, 3
    case = lossy_case("readout_copy_start", 128, readout_value(latency, window))
    case.readout = WitnessReadout(case.readout.ready)

    # a restart after slot 520, so that the first three slots after the next crossing-zero
    # have t(s) + 3 free of pipeline writes. A burst from that crossing-zero reads windows
    # before the restart and falls behind until the crossings after the restart overwrite
    # their rows, and the record where that starts is lost or not by the cycle of the first
    # copy.
    restart, burst = 520, 27
    first = restart + 7
    light = range(first - latency - 2, first + burst - latency + window + 2)
    accepts = []
    for count in range(restart + 1):
        slot = lossy_slot(case, 1 if count == 0 else 0, count in light)
    case.apb_write(slot, 2, regs.CTRL, regs.CTRL_RESTART, err=0)
    for number in range(1, 7):
        case.idle_slot(comment=f"drain {number}")
    waiting_blocks(case, 2)
    for count in range(120):
        fc = (1 if count == 0 else 0) | (ACCEPT if count < burst else 0)
        lossy_slot(case, fc, False)
        if fc & ACCEPT:
            accepts.append(window)
    lossy_close(case, accepts, ())
    case.run()

    witnesses, unseen = copy_witnesses(case)
    if not witnesses:
        raise ModelError(f"{case.name}: no event tells a copy start of t(s) + 3 from t(s) + 4")
    case.readout.witnesses = witnesses
    case.notes.append(f"restart after slot {restart}, then {burst} accepts at L {latency} W "
                      f"{window} in every slot from the crossing-zero, whose first three have "
                      f"t(s) + 3 free; {len(witnesses)} events lose other records with a copy "
                      f"start of t(s) + 4 in {sum(map(len, witnesses.values()))} copy states, "
                      f"{unseen} paths of drops meet none of them")
    return case


# occupancy and throttle count read in slot blocks, and throttle in every cycle up to a reset

def marks(high, low):
    return low << 16 | high


class Blocks:
    """Slot blocks of light traffic with accepts, in-block readout reads and ready pulses."""

    def __init__(self, case):
        self.case = case
        self.count = 0
        self.accepts = []

    def release(self, comment):
        """The stream held from the start released in a waiting block, and a block by which
        it must have drained. A hold keeps the events sent by pulses before a reset listed."""
        from .gen_readout import blocks, waiting_blocks

        case = self.case
        ready = case.readout.ready
        ready.holds = ((0, blocks(case)),)
        waiting_blocks(case, 2, comment)
        case.stim.idle(case.drain_cycles([1] * len(self.accepts), "always"))
        ready.drained = ready.drained + (blocks(case),)
        waiting_blocks(case, 2, "stream drained")

    def next(self, fc=0, reads=(), pulse=None, comment="", frames=True, optional=False):
        from .gen_readout import blocks

        case = self.case
        if self.count == 0:
            fc |= 1
            comment = comment or "crossing-zero"
        if frames:
            slot = quiet_slot(case, fc=fc, comment=comment)
        else:
            slot = case.slot(None, fc=fc, comment=comment)
        block = blocks(case) - 1
        for phase, address in reads:
            case.apb_read(slot, phase, address).optional = optional
        if pulse is not None:
            pulse_at(case, block, pulse)
        if fc & ACCEPT:
            self.accepts.append(block)
        self.count += 1
        return slot

    def wait(self, reads=(), pulse=None, comment="waiting", optional=False):
        from .gen_readout import blocks

        slot = self.case.idle_slot(comment=comment)
        for phase, address in reads:
            self.case.apb_read(slot, phase, address).optional = optional
        if pulse is not None:
            pulse_at(self.case, blocks(self.case) - 1, pulse)
        return slot


@test
def readout_reset_held():
    from .gen_readout import READ_BACK, readout_value, stop_slot, waiting_blocks

    high, low = 6, 3
    case = pulse_case("readout_reset_held", 129, {regs.READOUT: readout_value(1, 1)})
    case.stim.write(RO_WATERMARK, marks(high, low))
    case.stim.read(RO_WATERMARK, marks(high, low), 0)
    plan = Blocks(case)
    occupancy = (2, RO_OCCUPANCY)
    count = (2, RO_THROTTLE_COUNT)

    # eight one-beat events held, with reads in the slot after each accept and the one after
    # that, the count only while throttle is low at the slot starts around it
    plan.next(reads=[count])
    for number in range(8):
        plan.next()
        plan.next(ACCEPT)
        plan.next(reads=[occupancy])
        if number < high - 1:
            plan.next(reads=[count])

    # five events sent by pulses two slots apart bring the occupancy down to Lw
    for number in range(high - 1):
        plan.next(pulse=2 + number % 7)
        plan.next(reads=[occupancy])
    for _ in range(2):
        plan.next(reads=[count])
        plan.next(reads=[occupancy])

    # throttle high again, then a reset with six events held
    plan.next()
    for number in range(3):
        plan.next(ACCEPT)
        plan.next(reads=[occupancy])
        plan.next()
    plan.next(frames=False, comment="no frames, reset follows")
    case.stim.reset(5)
    case.notes.append(f"marks H {high} and Lw {low}, stream held, 8 one-beat events, 5 sent by "
                      "pulses, 3 more, then a reset with 6 held")

    # the readout registers from the first cycle after the reset
    plan.count = 0
    plan.next(reads=[(0, RO_OCCUPANCY)], comment="first cycle after reset, crossing-zero")
    plan.next(reads=[(0, RO_THROTTLE_COUNT)])
    plan.next(reads=[(0, RO_WATERMARK)])
    for number in range(4):
        plan.next(ACCEPT)
        plan.next(reads=[occupancy])
        plan.next(reads=[count])
    stop_slot(case, case.rng)
    waiting_blocks(case, 2, "waiting, stream held")
    for address in (RO_OCCUPANCY, RO_THROTTLE_COUNT, RO_ACCEPT_COUNT, RO_WINDOW_ERROR_COUNT):
        case.stim.read(address)
    plan.release("waiting, stream released")
    for address in READ_BACK + (RO_OCCUPANCY, RO_THROTTLE_COUNT):
        case.stim.read(address)
    case.stim.end(24)
    case.run()
    if case.readout.schedule.taken != len(case.readout.ready.pulses):
        raise ModelError(f"{case.name}: {case.readout.schedule.taken} of "
                         f"{len(case.readout.ready.pulses)} pulses send an event")
    in_block = [access for access in case.readout.in_block if not access.blocking]
    values = sorted({access.data for access in in_block if access.addr == RO_THROTTLE_COUNT})
    case.notes.append(f"{len(in_block)} in-block reads of RO_OCCUPANCY and RO_THROTTLE_COUNT, "
                      f"the count read as {', '.join(map(str, values))}")
    return case


# throttle across both marks, the stream held and sent one event at a time

@test
def readout_throttle_edge():
    from .gen_readout import blocks, readout_value, stop_slot

    high, low = 5, 2
    case = pulse_case("readout_throttle_edge", 130, {regs.READOUT: readout_value(1, 1)})
    case.stim.write(RO_WATERMARK, marks(high, low))
    plan = Blocks(case)
    occupancy = (2, RO_OCCUPANCY)
    count = (2, RO_THROTTLE_COUNT)
    pulses = 0

    def accept():
        plan.next()
        plan.next(ACCEPT)
        plan.next(reads=[occupancy])

    def send(phase):
        nonlocal pulses
        plan.next(pulse=phase)
        plan.next(reads=[occupancy])
        plan.next(reads=[count], optional=True)
        pulses += 1

    # up to H, where throttle rises, down to Lw through the band where it holds, where it
    # falls, and up through the band again
    plan.next(reads=[count])
    for _ in range(high):
        accept()
    for phase in (4, 8, 0):
        send(phase)
    plan.next(reads=[count])
    for _ in range(high - low):
        accept()
    for phase in (1, 7):
        send(phase)
    stop_slot(case, case.rng)
    plan.wait(reads=[occupancy])

    # marks moved while the slot waits and the occupancy holds at high - 2
    held = high - 2
    for new_high, new_low in ((held + 1, held - 1), (held, held - 1), (held + 2, held + 1),
                              (held + 2, held), (held + 1, held)):
        case.stim.write(RO_WATERMARK, marks(new_high, new_low))
        case.stim.read(RO_WATERMARK, marks(new_high, new_low), 0)
        for _ in range(2):
            plan.wait(reads=[count])
        case.stim.read(RO_THROTTLE_COUNT)

    # a second run from a crossing-zero with the marks back, the count cleared, then every
    # event sent by a pulse while the slot waits
    case.stim.write(RO_WATERMARK, marks(high, low))
    case.stim.write(RO_THROTTLE_COUNT, 0)
    case.stim.read(RO_THROTTLE_COUNT)
    plan.count = 0
    plan.next(reads=[count])
    for _ in range(high - held + 1):
        accept()
    send(5)
    stop_slot(case, case.rng)
    left = len(plan.accepts) - pulses
    for number in range(left):
        plan.wait(pulse=3 + number % 5)
        plan.wait(reads=[occupancy])
        plan.wait(reads=[count], optional=True)
    plan.wait()
    case.readout.ready.holds = ((0, blocks(case)),)
    for address in (RO_OCCUPANCY, RO_THROTTLE_COUNT, RO_ACCEPT_COUNT, RO_DROP_COUNT,
                    RO_WINDOW_ERROR_COUNT, RO_WATERMARK):
        case.stim.read(address)
    case.stim.end(24)
    case.run()
    if case.readout.schedule.taken != len(case.readout.ready.pulses):
        raise ModelError(f"{case.name}: {case.readout.schedule.taken} of "
                         f"{len(case.readout.ready.pulses)} pulses send an event")
    levels = case.readout.throttle[1][1]
    rises = int(((levels[1:] == 1) & (levels[:-1] == 0)).sum())
    unchecked = sum(access.data == DONT_CARE for access in case.readout.in_block)
    case.notes.append(f"marks H {high} and Lw {low}, one-beat events, the stream held "
                      f"throughout and {len(case.readout.ready.pulses)} events sent by "
                      f"single ready cycles, throttle rising {rises} times, the marks moved "
                      f"while waiting with {held} crossings held, {unchecked} in-block reads "
                      "of RO_THROTTLE_COUNT near a step of the count left unchecked")
    return case
