import copy
from dataclasses import dataclass, field

import numpy as np

from . import geometry as geo
from . import regs
from .chip import Model, ModelError
from .crc import crc16_rows
from .monitor import Masked
from .stim import Slot, StimulusError

WINDOW_NEAREST = 4
ACCEPT_SPACING = 3
NUMBER_MASK = 0xFF_FFFF
COUNTER_MAX = 0xFFFF_FFFF

EVENT_MARK = 0xEB
RECORD_MARK = 0xCB
CODES_PER_BEAT = 4
BEAT_MASK = (1 << 64) - 1
STATUS_BITS = 3
FIRST_STATUS_LINKS = 21
RECORD_FIXED_BEATS = 7
BITMAP_BEATS = 4
LOST_BIT = 53

# pipeline rows of a crossing, written from t(N) + 27 (t(N) + 22 in the reduced build), and the
# first cycle after the accept in which its rows may be read
PIPE_ROWS = 4
WRITE_FULL, WRITE_REDUCED = 27, 22
COPY_START = 3

# Events in flight at a reset with a free stream may be sent whole, cut or not at all. Those that
# a sink taking one beat in this many cycles, from RESET_SINK_START cycles after the accept,
# would have taken before the reset are expected whole.
RESET_SINK_CYCLES = {"always": 2, "random": 3}
RESET_SINK_START = 64

RO_WATERMARK = 0x8000
RO_OCCUPANCY = 0x8004
RO_ACCEPT_COUNT = 0x8008
RO_DROP_COUNT = 0x800C
RO_WINDOW_ERROR_COUNT = 0x8010
RO_THROTTLE_COUNT = 0x8014

WATERMARK_MASK = 0x00FF_00FF
COUNTERS = (RO_ACCEPT_COUNT, RO_DROP_COUNT, RO_WINDOW_ERROR_COUNT)
NAMES = {
    RO_WATERMARK: "RO_WATERMARK", RO_OCCUPANCY: "RO_OCCUPANCY",
    RO_ACCEPT_COUNT: "RO_ACCEPT_COUNT", RO_DROP_COUNT: "RO_DROP_COUNT",
    RO_WINDOW_ERROR_COUNT: "RO_WINDOW_ERROR_COUNT", RO_THROTTLE_COUNT: "RO_THROTTLE_COUNT",
}


def watermark_reset():
    """Reset value of RO_WATERMARK, H of 3 * DERAND_EVENTS and Lw of 2 * DERAND_EVENTS."""
    return 2 * geo.DERAND_EVENTS << 16 | 3 * geo.DERAND_EVENTS


# the counters and interrupt causes of an accept at t(s) change in one cycle of t(s) + 1 to
# t(s) + 4, and a read in the cycle of the change may see either value
ACCEPT_SETTLE = 6
ACCEPT_FIRST, ACCEPT_LAST = 1, 4

# RO_THROTTLE_COUNT counts slot k in one cycle of t(k) + 1 to t(k) + 5
THROTTLE_FIRST, THROTTLE_LAST = 1, 5


@dataclass
class Event:
    number: int
    reset: int
    cycle: int
    slot: int
    latency: int
    window: int
    error: bool
    dropped: bool = False
    after_drop: bool = False
    slots: list = field(default_factory=list)
    beats: list = None
    sent: int = None
    may_drop: bool = False
    flag_open: bool = False
    copy: list = field(default_factory=list)
    open: bool = False
    segment: int = None


@dataclass
class Ready:
    """Sink ready pattern as the case file gives it: at most `beats` beats before block `block`,
    then `pattern`. A scheduled sink is also held low over the blocks of `holds` (first block,
    block that ends the hold), and `drained` names the blocks by whose start every event
    accepted before them must have been sent. With `lossy`, accepts may come faster than every
    three slots, an accept whose drop depends on the stream timing is decided by the testbench
    from the stream it sees, and the records lost follow from the drops by the copy sequence."""
    pattern: str = "always"
    block: int = 0
    beats: int = 0
    scheduled: bool = False
    holds: tuple = ()
    drained: tuple = ()
    lossy: bool = False

    def line(self):
        return f"ready {self.pattern} {self.block} {self.beats}"


class Readout:
    """Accepts, windows, derandomizer occupancy and the events of the readout stream."""

    def __init__(self, ready=None):
        self.ready = ready or Ready()
        self.control = None
        self.timeline = None
        self.events = []
        self.held_stream = 0
        self.high_from = {}
        self.reset_number = 0
        self.schedule = None
        self.kept = []
        self.mark_changes = [(0, watermark_reset())]
        self.throttle_clears = []
        self.late_reads = []
        self.throttle = None
        self.trial = False
        self.beats = None
        self.clear()

    def bind(self, control, timeline):
        self.control = control
        self.timeline = timeline
        self.ready_cycle = (timeline.block_start[self.ready.block]
                            if self.ready.block < len(timeline.block_start) else timeline.cycles)
        self.reset_starts = [first for first, _ in timeline.resets]
        self.scanned = 0
        if self.ready.scheduled:
            self.schedule = Schedule(self.ready, timeline)

    def clear(self):
        self.slot_of = {}
        self.next_number = 0
        self.held = 0
        self.drop_pending = False
        self.drop_open = False
        self.last_accept = None
        self.steps = {address: [] for address in COUNTERS}
        self.clears = {address: [] for address in COUNTERS}
        self.watermark = watermark_reset()

    def sync(self, cycle):
        """Start over after every reset that began before this cycle, and learn the new slots."""
        number = sum(1 for first in self.reset_starts if first < cycle)
        if number != self.reset_number:
            self.reset_number = number
            self.clear()
        slots = self.control.slots
        last_reset = max((first for first in self.reset_starts if first < cycle), default=-1)
        while self.scanned < len(slots):
            record = slots[self.scanned]
            if record.cycle > last_reset:
                self.slot_of[record.count] = record
            self.scanned += 1

    # accepts

    def accept(self, cycle, slot):
        self.sync(cycle + 1)
        if self.last_accept is not None and slot.count - self.last_accept < ACCEPT_SPACING \
                and not self.trial and not (self.ready.lossy and self.schedule is not None):
            raise StimulusError(f"cycle {cycle}: accepts {slot.count - self.last_accept} slots "
                                "apart can lose records, which only a lossy scheduled sink "
                                "models")
        self.last_accept = slot.count
        latency = slot.settings.readout_latency
        window = slot.settings.readout_window or 1
        first = slot.count - latency
        reach = geo.PIPE_DEPTH - 32 if geo.PIPE_DEPTH >= 64 else 4
        capacity = 4 * geo.DERAND_EVENTS
        error = False
        rows = []
        for x in range(first, first + window):
            record = self.slot_of.get(x)
            if not WINDOW_NEAREST <= slot.count - x <= reach or record is None \
                    or not record.crossing:
                error = True
            rows.append(record)

        event = Event(self.next_number, self.reset_number, cycle, slot.count, latency, window,
                      error, slots=[] if error else rows, segment=slot.segment)
        self.next_number = (self.next_number + 1) & NUMBER_MASK
        self.events.append(event)
        size = 1 if error else window
        self.count(RO_ACCEPT_COUNT, cycle)

        # the stream has taken no beat yet, so the occupancy is the sum of the events held,
        # and otherwise the stream timing is unknown and the event is taken as not dropped
        if self.schedule is not None:
            fits = self.fits(cycle, size)
            if fits is None:
                self.open_drop(event, cycle, size, error, window)
                return
        elif cycle < self.ready_cycle and self.ready.beats == 0:
            self.held_stream += 1
            fits = self.held + size <= capacity
        else:
            fits = True
        if not fits:
            # a dropped accept counts only as a drop, also when its window is in error
            event.dropped = True
            self.drop_pending = True
            self.count(RO_DROP_COUNT, cycle)
            self.raise_irq(regs.IRQ_DERAND_OVERFLOW, cycle)
            return
        self.held += size
        if self.schedule is not None:
            beats = self.beats.get(cycle) if self.beats else None
            held = self.schedule.place(cycle, size, error, window, beats)
            event.open = held.open
            self.kept.append(held)
        event.after_drop = self.drop_pending
        event.flag_open = self.drop_open
        self.drop_pending = False
        self.drop_open = False
        if self.held >= self.watermark & 0xFF:
            self.high_from.setdefault(self.reset_number, cycle + 2)
        if error:
            self.count(RO_WINDOW_ERROR_COUNT, cycle)
            self.raise_irq(regs.IRQ_WINDOW_ERROR, cycle)

    def occupancy(self, cycle, bound):
        """Occupancy of a cycle with the events released as early (0) or as late (1) as the
        stream allows."""
        return sum(held.size[bound] for held in self.kept
                   if held.accept < cycle < held.release[bound])

    def fits(self, cycle, size):
        """Whether the event fits, or None in a lossy case where that depends on the stream."""
        capacity = 4 * geo.DERAND_EVENTS
        low, high = self.occupancy(cycle, 0), self.occupancy(cycle, 1)
        if (low + size <= capacity) != (high + size <= capacity):
            if self.ready.lossy:
                return None
            raise StimulusError(f"cycle {cycle}: the accept fits beside an occupancy of {low} "
                                f"but not of {high}, so its drop depends on the stream timing")
        return high + size <= capacity

    def open_drop(self, event, cycle, size, error, window):
        """An event that may be dropped: held at the latest, absent at the earliest, and the
        drop count and the interrupt cause no longer pinned down."""
        if error:
            raise StimulusError(f"cycle {cycle}: a window error whose drop depends on the "
                                "stream timing")
        event.may_drop = True
        event.flag_open = self.drop_open or self.drop_pending
        self.drop_open = True
        beats = self.beats.get(cycle) if self.beats else None
        held = self.schedule.place(cycle, size, error, window, beats, counted=False)
        event.open = held.open
        self.kept.append(held)
        for address in (RO_DROP_COUNT, regs.IRQ_STATUS):
            self.control.unsettle(address, cycle, self.timeline.cycles + 1,
                                  "an accept whose drop depends on the stream timing")

    def count(self, address, cycle):
        # a read completing by t(s) is taken before the accept, which the control unit samples
        # after the accesses of its cycle, and one completing from t(s) + 5 after it
        self.steps[address].append((cycle + ACCEPT_FIRST, cycle + ACCEPT_LAST))
        self.control.unsettle(address, cycle + ACCEPT_FIRST, cycle + ACCEPT_LAST + 1,
                              f"{NAMES[address]} follows an accept")

    def raise_irq(self, bit, cycle):
        self.control.raise_irq(bit, cycle, ACCEPT_FIRST, ACCEPT_LAST, ACCEPT_SETTLE,
                               "IRQ_STATUS follows an accept")

    # registers

    @property
    def counter(self):
        """Every event counter once the last accept has settled."""
        return {address: self.counter_value(1 << 62, address) for address in COUNTERS}

    def counter_value(self, cycle, address):
        """An event counter read in cycle. Each accept steps it in one cycle of its window, and a
        clearing write completing in that cycle or before it keeps the step. A step that may
        fall on either side of the last clear, or in the cycle of the read, leaves the read
        open between the counts."""
        clear = max((done for done in self.clears[address] if done < cycle), default=-1)
        low = high = 0
        for first, last in self.steps[address]:
            counted = set()
            for step in range(first, last + 1):
                if step < clear:
                    counted.add(0)
                elif step < cycle:
                    counted.add(1)
                elif step == cycle:
                    counted.update((0, 1))
                else:
                    counted.add(0)
            low += min(counted)
            high += max(counted)
        low, high = min(low, COUNTER_MAX), min(high, COUNTER_MAX)
        if low == high:
            return low
        return Masked(range(low, high + 1))

    def read(self, cycle, address):
        self.sync(cycle)
        if address in COUNTERS:
            return self.counter_value(cycle, address), 0
        if address == RO_WATERMARK:
            return self.watermark, 0
        if self.trial and address in (RO_OCCUPANCY, RO_THROTTLE_COUNT):
            return 0, 0
        if self.schedule is not None and address in (RO_OCCUPANCY, RO_THROTTLE_COUNT):
            if self.control.state != "waiting":
                raise StimulusError(f"cycle {cycle}: {NAMES[address]} is read while the slot "
                                    "runs")
            self.late_reads.append((cycle, address))
            return None, 0
        if address in NAMES:
            raise StimulusError(f"cycle {cycle}: {NAMES[address]} depends on the stream timing "
                                "and is not modelled")
        return 0, 1

    def write(self, cycle, address, data, strobe, pending):
        self.sync(cycle)
        if address in COUNTERS:
            self.clears[address].append(cycle)
            return 0
        if address == RO_WATERMARK:
            value = regs.merge(self.watermark, data, strobe, WATERMARK_MASK)
            pending.append(lambda: setattr(self, "watermark", value))
            self.mark_changes.append((cycle + 1, value))
            return 0
        if address == RO_THROTTLE_COUNT:
            if self.trial:
                return 0
            if self.schedule is None:
                raise StimulusError(f"cycle {cycle}: RO_THROTTLE_COUNT is not modelled")
            if self.control.state != "waiting" and not self.pinned_access(cycle):
                raise StimulusError(f"cycle {cycle}: RO_THROTTLE_COUNT is cleared while the "
                                    "slot runs by an access without pinned wait states")
            self.throttle_clears.append(cycle)
            return 0
        return 1

    # events

    def finish(self, crossings):
        """Beats of every event sent, from the crossing records of the window slots."""
        by_cycle = {crossing.cycle: crossing for crossing in crossings}
        for event in self.events:
            if event.dropped:
                continue
            beats = [EVENT_MARK << 56 | int(event.error) << 55 | int(event.after_drop) << 54
                     | (event.window & 0x3) << 52 | (event.slot & 0xFFFF) << 32 | event.number]
            for offset, record in enumerate(event.slots):
                beats += record_beats(by_cycle[record.cycle], offset, record.count)
            event.beats = beats
        if self.schedule is not None:
            self.schedule.check_drained(self)
            self.throttle = self.throttle_trace()
            self.fill_late_reads()
        if self.ready.lossy and self.schedule is not None:
            for number in sorted({event.reset for event in self.events}):
                group = [event for event in self.events if event.reset == number]
                CopySequence(self.control.slots, self.reset_starts, number).follow(group)

    def throttle_trace(self):
        """Occupancy of every cycle for the earliest and the latest releases, and throttle for
        each of those with a watermark write in force from the next cycle or one later."""
        end = self.timeline.cycles + 1
        occupancy = np.zeros((2, end + 1), dtype=np.int64)
        for held in self.kept:
            for bound in (0, 1):
                occupancy[bound, held.accept + 1] += held.size[bound]
                occupancy[bound, min(held.release[bound], end)] -= held.size[bound]
        occupancy = np.cumsum(occupancy, axis=1)
        throttle = np.zeros((4, end + 1), dtype=np.int8)
        reset = self.timeline.rst
        for delay in (0, 1):
            high_mark = np.zeros(end + 1, dtype=np.int64)
            low_mark = np.zeros(end + 1, dtype=np.int64)
            # a reset restores the marks at once, a write from either of two cycles
            changes = [(cycle, value, True) for cycle, value in self.mark_changes]
            changes += [(first, watermark_reset(), False) for first in self.reset_starts]
            for cycle, value, written in sorted(changes):
                cycle += delay if written and cycle else 0
                high_mark[cycle:] = value & 0xFF
                low_mark[cycle:] = value >> 16 & 0xFF
            for bound in (0, 1):
                level = 0
                for cycle in range(end - 1):
                    if reset[cycle] or (cycle and reset[cycle - 1]):
                        level = 0
                    elif occupancy[bound, cycle] >= high_mark[cycle]:
                        level = 1
                    elif occupancy[bound, cycle] <= low_mark[cycle]:
                        level = 0
                    throttle[2 * delay + bound, cycle + 1] = level
        return occupancy, throttle

    def pinned(self, cycle):
        """throttle of a cycle, or None where the stream timing or a write leaves it open."""
        levels = self.throttle[1][:, cycle]
        if (levels != levels[0]).any():
            return None
        return int(levels[0])

    def marks_open(self, cycle):
        """Whether throttle of a cycle is open only because a watermark write applies from
        either of two cycles, the stream timing giving one level for each."""
        levels = self.throttle[1][:, cycle].reshape(-1, 2)
        return bool((levels[:, 0] == levels[:, 1]).all() and (levels != levels[0, 0]).any())

    def pinned_access(self, cycle):
        return any(access.access == cycle and access.write and access.waits is not None
                   for access in self.timeline.accesses)

    def fill_late_reads(self):
        occupancy = self.throttle[0]
        reads = {access.access: access for access in self.timeline.accesses
                 if not access.write}
        phases = [slot.cycle for slot in self.control.slots]
        for cycle, address in self.late_reads:
            if address == RO_OCCUPANCY:
                # the value of one of the two cycles before the completing access phase
                span = occupancy[:, cycle - 2:cycle + 1]
                if (span != span[0, 0]).any():
                    raise StimulusError(f"cycle {cycle}: RO_OCCUPANCY is not pinned down, "
                                        f"{span.min()} to {span.max()} crossings")
                value = int(span[0, 0])
            else:
                counted = self.throttle_counted(phases, cycle, cycle)
                if counted and counted[-1][0] > cycle - ACCEPT_SETTLE:
                    raise StimulusError(f"cycle {cycle}: RO_THROTTLE_COUNT read right after a "
                                        "slot start")
                value = self.throttle_value(cycle, counted)
            expect_read(reads[cycle], value)

    def throttle_counted(self, phases, first, last):
        """Slot starts that RO_THROTTLE_COUNT may have counted for a read completing in first
        to last, since the last reset, each with its level and whether the last clearing write
        before the read may have taken its step.

        A clear completing in cycle c keeps the step of slot k when c is t(k) + 1 or earlier,
        because a step in the cycle of the clear is counted, and takes it when c is after
        t(k) + 5. In between either can happen."""
        since = max([0] + [end for _, end in self.timeline.resets if end <= first])
        clear = max((done for done in self.throttle_clears if since <= done < first),
                    default=None)
        counted = []
        for phase in phases:
            if not since <= phase < last:
                continue
            if clear is not None and clear > phase + THROTTLE_LAST:
                continue
            open_step = clear is not None and clear > phase + THROTTLE_FIRST
            counted.append((phase, self.pinned(phase), open_step))
        return counted

    def throttle_value(self, cycle, counted):
        """The count from the slot starts counted, a range where a level or a step is open.
        A level is only left open by a watermark write that may apply from either cycle."""
        low = high = 0
        for phase, level, open_step in counted:
            if level is None and not self.marks_open(phase):
                raise StimulusError(f"cycle {cycle}: RO_THROTTLE_COUNT counts a slot whose "
                                    "throttle depends on the stream timing")
            if level == 0:
                continue
            high += 1
            low += int(level == 1 and not open_step)
        low, high = min(low, COUNTER_MAX), min(high, COUNTER_MAX)
        return low if low == high else Masked(range(low, high + 1))

    def sent(self):
        """Events that are sent, those that may be dropped included."""
        return [event for event in self.events if not event.dropped]

    def lines(self):
        """The stream lines of expect.txt. Events still held at a reset are cut there."""
        lines = [self.ready.line()]
        resets = self.reset_starts
        sent = self.sent()
        output = []
        budget = self.ready.beats
        for number in sorted({event.reset for event in sent}):
            group = [event for event in sent if event.reset == number]
            cut_at = resets[number] if number < len(resets) else None
            if cut_at is None:
                output += [("event", event) for event in group]
                continue
            if cut_at > self.ready_cycle:
                output += self.free_at_reset(group, cut_at)
                continue
            for event in group:
                if budget <= 0:
                    break
                if budget >= len(event.beats):
                    output.append(("event", event))
                else:
                    output.append(("partial", event))
                    event.sent = budget
                budget -= len(event.beats)
        if self.schedule is not None:
            lines += self.schedule.lines(self)
        lines.append(f"stream {len(output)}")
        for kind, event in output:
            beats = event.beats[:event.sent] if kind == "partial" else event.beats
            words = " ".join(f"{beat:016x}" for beat in beats)
            lines.append(f"{'partial' if kind == 'partial' else 'event'} {event.reset} {words}")
            if event.may_drop:
                size = 1 if event.error else event.window
                block = self.timeline.block_start.index(event.cycle)
                lines.append(f"may_drop {block} {4 * geo.DERAND_EVENTS - size}")
            if event.flag_open:
                lines.append("flag_open")
            if kind == "open":
                lines.append("reset_open")
            lost = 0
            for _, _, _, mask in event.copy:
                lost |= mask
            for offset, record in enumerate(event.slots):
                if lost >> offset & 1:
                    words = " ".join(f"{beat:016x}" for beat in lost_beats(offset, record.count))
                    lines.append(f"lost_form {offset} {words}")
            for state, kept, dropped, mask in event.copy:
                lines.append(f"copy {state} {kept} {'-' if dropped is None else dropped} {mask}")
        if self.schedule is not None:
            return lines + self.throttle_cycle_lines()
        return lines + self.throttle_lines()

    def free_at_reset(self, group, cut_at):
        """The events of a free stream before a reset, those the slow sink would not have
        taken by then left open."""
        if self.schedule is not None:
            return [("open" if event.open else "event", event) for event in group]
        if self.ready.block or self.ready.beats or self.ready.pattern not in RESET_SINK_CYCLES:
            raise StimulusError(f"events are in flight at the reset in cycle {cut_at} with "
                                "the stream free, so what was sent is not pinned down")
        output = []
        sink = 0
        for event in group:
            start = max(sink, event.cycle + RESET_SINK_START)
            sink = start + RESET_SINK_CYCLES[self.ready.pattern] * len(event.beats)
            output.append(("event" if sink < cut_at else "open", event))
        return output

    def throttle_cycle_lines(self):
        """throttle in every slot block cycle where it is pinned down, by cycle index
        PHASES * block + phase."""
        lines = []
        run = None
        for block, start in enumerate(self.timeline.block_start):
            for phase in range(geo.PHASES):
                index = geo.PHASES * block + phase
                level = self.pinned(start + phase)
                if run is not None and (level != run[2] or index != run[1] + 1):
                    lines.append(f"throttle_cycles {run[0]} {run[1]} {run[2]}")
                    run = None
                if level is None:
                    continue
                run = (run[0] if run else index, index, level)
        if run is not None:
            lines.append(f"throttle_cycles {run[0]} {run[1]} {run[2]}")
        return lines

    def throttle_lines(self):
        """throttle at phase 0 while the stream is held: the occupancy only grows, so throttle
        is low until the accept that reaches the high mark and high from two cycles later. A
        stream whose beat count ends inside the first event of a reset also holds every event,
        and each stretch between resets is taken on its own."""
        if not self.ready.block:
            return []
        resets = [(first, last) for first, last in self.timeline.resets
                  if first < self.ready_cycle]
        begins = [0] + [last for _, last in resets]
        ends = [first for first, _ in resets] + [self.ready_cycle + 1]
        sent = self.sent()
        budget = self.ready.beats
        runs = []
        for number, (begin, end) in enumerate(zip(begins, ends)):
            group = [event for event in sent if event.reset == number]
            if group:
                held = budget < len(group[0].beats)
                budget -= min(budget, sum(len(event.beats) for event in group))
                if not held:
                    continue
            high_from = self.high_from.get(number, end)
            for block, start in enumerate(self.timeline.block_start):
                if not begin <= start < end:
                    continue
                value = int(start >= high_from)
                if runs and runs[-1][2] == value and runs[-1][1] == block - 1:
                    runs[-1][1] = block
                else:
                    runs.append([block, block, value])
        return [f"throttle_at {first} {last} {value}" for first, last, value in runs]

    def summary(self):
        sent = self.sent()
        records = sum(len(event.slots) for event in sent)
        errors = sum(event.error for event in sent)
        dropped = sum(event.dropped for event in self.events)
        text = (f"readout: {len(self.events)} accepts, {len(sent)} events, {records} records, "
                f"{errors} window errors, {dropped} dropped")
        earlier = sum(record.segment != event.segment for event in sent for record in event.slots)
        if earlier:
            text += f", {earlier} records of crossings from before a restart"
        if self.schedule is not None:
            pinned = sum(self.pinned(start + phase) is not None
                         for start in self.timeline.block_start for phase in range(geo.PHASES))
            holds = [f"{first} to {last - 1}" for first, last in self.ready.holds]
            if self.ready.block:
                holds.insert(0, f"0 to {self.ready.block - 1}")
            text += (", stream held in blocks " + (", ".join(holds) or "none")
                     + f", throttle pinned down in {pinned} block cycles")
            open_drops = sum(event.may_drop for event in self.events)
            if open_drops:
                text += f", {open_drops} drops decided by the stream"
            if self.ready.lossy:
                lossy = sum(any(mask for *_, mask in event.copy) for event in self.events)
                always = sum(all(mask for *_, mask in event.copy) and bool(event.copy)
                             for event in self.events)
                states = max((len(event.copy) for event in self.events), default=0)
                text += (f", records lost in {lossy} events for some drops and in {always} for "
                         f"every drop, up to {states} copy states an event")
            return text
        text += (f", drops follow the occupancy rule for the {self.held_stream} accepts made "
                 "while the stream was held and the others are taken as not dropped")
        return text


@dataclass
class Held:
    """A kept event in the derandomizer: accept cycle, crossings counted at the earliest and at
    the latest releases, and the first cycle it is no longer held in each. An open event may
    still be held at the next reset, which discards it."""
    accept: int
    size: tuple
    release: tuple
    open: bool = False


class Schedule:
    """The tready schedule of a scheduled sink. While the stream is free an event leaves at
    some cycle no earlier than one beat a cycle allows, and no later than the next block by
    which the case expects the stream drained."""

    def __init__(self, ready, timeline):
        if ready.pattern != "always" or ready.beats:
            raise StimulusError("a scheduled sink is ready in every cycle it is not held")
        self.ready = ready
        self.timeline = timeline
        starts = timeline.block_start

        def at(block):
            return starts[block] if block < len(starts) else timeline.cycles

        self.free_from = at(ready.block)
        self.holds = [(at(first), at(last)) for first, last in ready.holds]
        self.drained = [at(block) for block in ready.drained]
        self.loose = set(timeline.loose)
        self.resets = [first for first, _ in timeline.resets[1:]]
        self.sink = 0
        self.placed = 0

    def free(self, cycle):
        return cycle >= self.free_from and not any(first <= cycle < last
                                                   for first, last in self.holds)

    def place(self, accept, size, error, window, beats=None, counted=True):
        """The earliest and latest releases of a kept event, or of one that may be dropped
        (not counted), which is taken as absent at the earliest."""
        later = [first for first in self.drained if first > accept]
        latest = later[0] + 1 if later else self.timeline.cycles + 2

        # a reset empties the sink and discards what is still held
        cut = min((first for first in self.resets if first > accept), default=None)
        if any(self.placed < first < accept for first in self.resets):
            self.sink = 0
        self.placed = accept
        open_at_reset = cut is not None and latest > cut
        if cut is not None:
            latest = min(latest, cut)
        if not counted:
            return Held(accept, (0, size), (accept + 1, latest), open_at_reset)

        # a blocking access lasts longer in the testbench than here, so the events still
        # going out when one starts are taken as leaving there at the earliest
        if beats is None:
            beats = 1 if error else 1 + RECORD_FIXED_BEATS * window
        cycle = max(self.sink, accept + 1)
        end = self.timeline.cycles
        while cycle < end:
            if self.free(cycle):
                if cycle in self.loose:
                    beats = 0
                    self.sink = cycle
                    break
                beats -= 1
                if beats == 0:
                    self.sink = cycle + 1
                    break
            cycle += 1
        earliest = cycle + 1 if cycle < end else end + 1
        if cut is not None:
            earliest = min(earliest, cut)
        if earliest > latest:
            raise StimulusError(f"the event accepted at cycle {accept} cannot be sent by the "
                                f"drained block at cycle {later[0]}")
        return Held(accept, (size, size), (earliest, latest), open_at_reset)

    def check_drained(self, readout):
        """Events sent by each drained block, fewest and most."""
        self.expected = []
        sent = readout.sent()
        for block, first in zip(self.ready.drained, self.drained):
            before = [event for event in sent if event.cycle < first]
            self.expected.append((block, sum(not event.may_drop and not event.open
                                             for event in before), len(before)))

    def lines(self, readout):
        lines = [f"hold {first} {last}" for first, last in self.ready.holds]
        for block, fewest, most in self.expected:
            lines.append(f"drained {block} {fewest}" + (f" {most}" if most != fewest else ""))
        return lines


class CopySequence:
    """Rows of the kept windows read from the pipeline one a cycle in accept order, in the
    cycles that pipeline writes leave free. All that the rest of the sequence depends on is the
    first cycle in which the next row could be read, and that is the copy state. Every event
    gets the states it may meet, with their successors and lost records."""

    def __init__(self, slots, reset_starts, number=None):
        offset = WRITE_FULL if geo.PIPE_DEPTH >= 64 else WRITE_REDUCED
        number = len(reset_starts) if number is None else number
        begin = reset_starts[number - 1] if number else -1
        end = reset_starts[number] if number < len(reset_starts) else None
        self.writes = set()
        self.written = {}
        for slot in slots:
            if slot.crossing and slot.cycle > begin and (end is None or slot.cycle < end):
                self.writes.update(range(slot.cycle + offset, slot.cycle + offset + PIPE_ROWS))
                self.written[slot.count] = slot.cycle + offset + PIPE_ROWS - 1
        self.last = max(self.written, default=0)

    def free(self, cycle):
        while cycle in self.writes:
            cycle += 1
        return cycle

    def overwritten(self, count):
        """Cycle of the last write of the next crossing on the row of slot `count`."""
        later = count + geo.PIPE_DEPTH
        while later <= self.last:
            if later in self.written:
                return self.written[later]
            later += geo.PIPE_DEPTH
        return None

    def copy(self, state, event):
        """The state after a kept event and its lost records, a bit per offset."""
        cycle = state
        lost = 0
        for offset, record in enumerate(event.slots):
            for _ in range(PIPE_ROWS):
                cycle = self.free(cycle) + 1
            limit = self.overwritten(record.count)
            if limit is not None and cycle - 1 > limit:
                lost |= 1 << offset
        return cycle, lost

    def follow(self, events):
        """The events of one run from reset, whose copy sequence starts empty."""
        number = {}
        states = {0}
        for event in events:
            if event.dropped or event.error:
                continue
            # every later accept comes no earlier, so states before this one's first read cycle
            # are the same state
            first = event.cycle + COPY_START
            reached = set()
            for state in sorted(states):
                start = self.free(max(state, first))
                after, lost = self.copy(start, event)
                reached.add(after)
                if event.may_drop:
                    reached.add(start)
                for key in (state, start, after):
                    number.setdefault(key, len(number))
                dropped = number[start] if event.may_drop else None
                event.copy.append((number[state], number[after], dropped, lost))
            states = reached
def expect_read(access, value):
    if access.data is None:
        access.data = value
    elif access.data != value:
        raise ModelError(f"read at cycle {access.access}: the case expects {access.data:x}, "
                            f"the model gives {value:x}")


def lost_beats(offset, count):
    """A record whose rows were overwritten before they were copied: the lost flag, n 0, and
    statuses and bitmap 0."""
    header = (RECORD_MARK << 56 | offset << 54 | 1 << LOST_BIT | (count & 0xFFFF) << 24)
    return [header] + [0] * (RECORD_FIXED_BEATS - 1)


def record_beats(crossing, offset, count):
    core = crossing.raw[geo.HALO:geo.HALO + geo.CORE, geo.HALO:geo.HALO + geo.CORE]
    codes = core.reshape(-1).astype(np.int64)
    nonzero = codes != 0
    beats = [RECORD_MARK << 56 | offset << 54 | crossing.bcid << 40 | (count & 0xFFFF) << 24
             | int(nonzero.sum())]
    status = [int(value) for value in crossing.status]
    split = min(FIRST_STATUS_LINKS, geo.LINKS)
    for links in (range(split), range(split, geo.LINKS)):
        word = 0
        for position, link in enumerate(links):
            word |= status[link] << (STATUS_BITS * position)
        beats.append(word)
    bitmap = 0
    for tower in np.flatnonzero(nonzero):
        bitmap |= 1 << int(tower)
    # the reduced build keeps all four bitmap beats, with the bits of missing towers 0
    beats += [bitmap >> (64 * word) & BEAT_MASK for word in range(BITMAP_BEATS)]
    values = codes[nonzero]
    for first in range(0, len(values), CODES_PER_BEAT):
        word = 0
        for lane, value in enumerate(values[first:first + CODES_PER_BEAT]):
            word |= int(value) << (16 * lane)
        beats.append(word)
    return beats


# crossing library of the compact stimulus

@dataclass
class LibrarySlot(Slot):
    """A slot block whose frames come from a library crossing, with one bcid for every link."""
    use: int = -1
    bcid: int = 0


class Library:
    """Payloads defined once in stim.txt and referenced by slot blocks, with fixed link skews."""

    def __init__(self, skew):
        self.skew = np.asarray(skew, dtype=np.int64)
        self.words = []

    def add(self, raw):
        self.words.append(geo.pack_links(raw))
        return len(self.words) - 1

    def lines(self):
        lines = ["skew " + " ".join(str(int(value)) for value in self.skew)]
        for number, words in enumerate(self.words):
            for link in range(geo.LINKS):
                payload = " ".join(f"{int(word):08x}" for word in words[link])
                lines.append(f"lib {number} {link} {payload}")
        return lines

    def apply(self, timeline, stimulus):
        """Writes the library frames into the link traces of a timeline built without them."""
        slots = [item for item in stimulus.items if isinstance(item, Slot)]
        used = [(timeline.block_start[index], slot.use, slot.bcid)
                for index, slot in enumerate(slots) if isinstance(slot, LibrarySlot)
                and slot.use >= 0]
        if not used:
            return
        table = np.array(used, dtype=np.int64)
        words = np.stack(self.words)
        crc = crc16_rows(words.reshape(-1, 8)).reshape(len(self.words), geo.LINKS)
        offsets = np.arange(geo.PHASES)
        for link in range(geo.LINKS):
            cycles = table[:, :1] + self.skew[link] + offsets[None, :]
            if timeline.valid[cycles, link].any():
                raise StimulusError(f"a library frame on link {link} meets another word")
            if timeline.rst[cycles].any():
                raise StimulusError(f"a library frame on link {link} runs into a reset")
            header = (table[:, 2] & 0xFFF) << 20 | crc[table[:, 1], link].astype(np.int64)
            timeline.valid[cycles, link] = True
            timeline.sof[cycles[:, 0], link] = True
            timeline.data[cycles[:, 0], link] = header.astype(np.uint32)
            timeline.data[cycles[:, 1:], link] = words[table[:, 1], link, :]


def render(stimulus, library=None):
    """stim.txt text, with the library first and a use line in each library slot block."""
    lines = library.lines() if library is not None else []
    for line in stimulus.render().splitlines():
        lines.append(line)
    if library is None:
        return "\n".join(lines) + "\n"
    slots = iter(item for item in stimulus.items if isinstance(item, Slot))
    output = []
    for line in lines:
        output.append(line)
        if line.split("#", 1)[0].split() == ["slot"]:
            slot = next(slots)
            if isinstance(slot, LibrarySlot) and slot.use >= 0:
                output.append(f"use {slot.use} {slot.bcid & 0xFFF:03x}")
    return "\n".join(output) + "\n"


class ReadoutModel(Model):
    """The chip model with the readout, and library frames written into the link traces."""

    def __init__(self, stimulus, readout, library=None):
        super().__init__(stimulus)
        if library is not None:
            library.apply(self.timeline, stimulus)
        self.readout = readout
        self.library = library
        self.control.readout = readout
        readout.bind(self.control, self.timeline)

    def run(self):
        if self.readout.schedule is not None and self.readout.beats is None:
            self.readout.beats = self.event_beats()
        super().run()
        self.readout.finish(self.crossings)
        return self

    def event_beats(self):
        """Beats of the event of every accept, from a run on a copy of the stimulus that
        drops nothing. The window contents do not depend on the drops."""
        trial = Readout()
        trial.trial = True
        model = ReadoutModel(copy.deepcopy(self.stimulus), trial, self.library)
        model.run()
        return {event.cycle: len(event.beats) for event in trial.events}
