from dataclasses import dataclass, field

import numpy as np

from . import geometry as geo
from . import regs
from .chip import Model
from .crc import crc16_rows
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

RO_WATERMARK = 0x8000
RO_OCCUPANCY = 0x8004
RO_ACCEPT_COUNT = 0x8008
RO_DROP_COUNT = 0x800C
RO_WINDOW_ERROR_COUNT = 0x8010
RO_THROTTLE_COUNT = 0x8014

WATERMARK_MASK = 0x00FF_00FF
WATERMARK_RESET = 32 << 16 | 48
COUNTERS = (RO_ACCEPT_COUNT, RO_DROP_COUNT, RO_WINDOW_ERROR_COUNT)
NAMES = {
    RO_WATERMARK: "RO_WATERMARK", RO_OCCUPANCY: "RO_OCCUPANCY",
    RO_ACCEPT_COUNT: "RO_ACCEPT_COUNT", RO_DROP_COUNT: "RO_DROP_COUNT",
    RO_WINDOW_ERROR_COUNT: "RO_WINDOW_ERROR_COUNT", RO_THROTTLE_COUNT: "RO_THROTTLE_COUNT",
}

# the counters and interrupt causes of an accept at t(s) change in one cycle of t(s) + 1 to
# t(s) + 4, and a read in the cycle of the change may see either value
ACCEPT_SETTLE = 6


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


@dataclass
class Ready:
    """Sink ready pattern as the case file gives it: at most `beats` beats before block `block`,
    then `pattern`."""
    pattern: str = "always"
    block: int = 0
    beats: int = 0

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
        self.clear()

    def bind(self, control, timeline):
        self.control = control
        self.timeline = timeline
        self.ready_cycle = (timeline.block_start[self.ready.block]
                            if self.ready.block < len(timeline.block_start) else timeline.cycles)
        self.reset_starts = [first for first, _ in timeline.resets]
        self.scanned = 0

    def clear(self):
        self.slot_of = {}
        self.next_number = 0
        self.held = 0
        self.drop_pending = False
        self.last_accept = None
        self.counter = {address: 0 for address in COUNTERS}
        self.watermark = WATERMARK_RESET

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
        if self.last_accept is not None and slot.count - self.last_accept < ACCEPT_SPACING:
            raise StimulusError(f"cycle {cycle}: accepts {slot.count - self.last_accept} slots "
                                "apart can lose window rows, which is not pinned down")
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
        if not error and any(record.segment != slot.segment for record in rows):
            raise StimulusError(f"cycle {cycle}: a window of crossings from before a restart, "
                                "read after the next crossing-zero, is not pinned down")

        event = Event(self.next_number, self.reset_number, cycle, slot.count, latency, window,
                      error, slots=[] if error else rows)
        self.next_number = (self.next_number + 1) & NUMBER_MASK
        self.events.append(event)
        size = 1 if error else window
        self.count(RO_ACCEPT_COUNT, cycle)

        # the stream has taken no beat yet, so the occupancy is the sum of the events held,
        # and otherwise the stream timing is unknown and the event is taken as not dropped
        if cycle < self.ready_cycle and self.ready.beats == 0:
            self.held_stream += 1
            fits = self.held + size <= capacity
        else:
            fits = True
        if not fits:
            if error:
                raise StimulusError(f"cycle {cycle}: a dropped accept with a window error is "
                                    "not pinned down")
            event.dropped = True
            self.drop_pending = True
            self.count(RO_DROP_COUNT, cycle)
            self.raise_irq(regs.IRQ_DERAND_OVERFLOW, cycle)
            return
        self.held += size
        event.after_drop = self.drop_pending
        self.drop_pending = False
        if self.held >= self.watermark & 0xFF:
            self.high_from.setdefault(self.reset_number, cycle + 2)
        if error:
            self.count(RO_WINDOW_ERROR_COUNT, cycle)
            self.raise_irq(regs.IRQ_WINDOW_ERROR, cycle)

    def count(self, address, cycle):
        self.counter[address] = min(self.counter[address] + 1, COUNTER_MAX)
        self.control.unsettle(address, cycle, cycle + ACCEPT_SETTLE,
                              f"{NAMES[address]} follows an accept")

    def raise_irq(self, bit, cycle):
        self.control.irq_status |= bit
        self.control.unsettle(regs.IRQ_STATUS, cycle, cycle + ACCEPT_SETTLE,
                              "IRQ_STATUS follows an accept")

    # registers

    def read(self, cycle, address):
        self.sync(cycle)
        if address in COUNTERS:
            return self.counter[address], 0
        if address == RO_WATERMARK:
            return self.watermark, 0
        if address in NAMES:
            raise StimulusError(f"cycle {cycle}: {NAMES[address]} depends on the stream timing "
                                "and is not modelled")
        return 0, 1

    def write(self, cycle, address, data, strobe, pending):
        self.sync(cycle)
        if address in COUNTERS:
            pending.append(lambda: self.counter.__setitem__(address, 0))
            return 0
        if address == RO_WATERMARK:
            value = regs.merge(self.watermark, data, strobe, WATERMARK_MASK)
            pending.append(lambda: setattr(self, "watermark", value))
            return 0
        if address == RO_THROTTLE_COUNT:
            raise StimulusError(f"cycle {cycle}: RO_THROTTLE_COUNT is not modelled")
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

    def sent(self):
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
                raise StimulusError(f"events are in flight at the reset in cycle {cut_at} with "
                                    "the stream free, so what was sent is not pinned down")
            for event in group:
                if budget <= 0:
                    break
                if budget >= len(event.beats):
                    output.append(("event", event))
                else:
                    output.append(("partial", event))
                    event.sent = budget
                budget -= len(event.beats)
        lines.append(f"stream {len(output)}")
        for kind, event in output:
            beats = event.beats if kind == "event" else event.beats[:event.sent]
            words = " ".join(f"{beat:016x}" for beat in beats)
            lines.append(f"{kind} {event.reset} {words}")
        return lines + self.throttle_lines()

    def throttle_lines(self):
        """throttle at phase 0 while the stream is held: the occupancy only grows, so throttle
        is low until the accept that reaches the high mark and high from two cycles later."""
        if self.ready.beats or not self.ready.block:
            return []
        resets = [(first, last) for first, last in self.timeline.resets
                  if first < self.ready_cycle]
        begin = resets[-1][1] if resets else 0
        high_from = self.high_from.get(len(resets), self.ready_cycle + 1)
        ranges = {}
        for block, start in enumerate(self.timeline.block_start):
            if begin <= start <= self.ready_cycle:
                ranges.setdefault(int(start >= high_from), []).append(block)
        return [f"throttle_at {blocks[0]} {blocks[-1]} {value}"
                for value, blocks in sorted(ranges.items())]

    def summary(self):
        sent = self.sent()
        records = sum(len(event.slots) for event in sent)
        errors = sum(event.error for event in sent)
        dropped = sum(event.dropped for event in self.events)
        text = (f"readout: {len(self.events)} accepts, {len(sent)} events, {records} records, "
                f"{errors} window errors, {dropped} dropped")
        text += (f", drops follow the occupancy rule for the {self.held_stream} accepts made "
                 "while the stream was held and the others are taken as not dropped")
        return text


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
    beats += [bitmap >> (64 * word) & BEAT_MASK for word in range(-(-len(codes) // 64))]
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
        self.control.readout = readout
        readout.bind(self.control, self.timeline)

    def run(self):
        super().run()
        self.readout.finish(self.crossings)
        return self
