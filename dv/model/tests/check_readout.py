import numpy as np

from ilmodel import geometry as geo
from ilmodel import regs, traffic
from ilmodel.gen_readout import ACCEPT, ReadoutCase, readout_value
from ilmodel.chip import SlotRecord
from ilmodel.readout import (RO_ACCEPT_COUNT, RO_DROP_COUNT, RO_OCCUPANCY, RO_THROTTLE_COUNT,
                             RO_WATERMARK, WRITE_FULL, CopySequence, Event, Library, Ready,
                             lost_beats, record_beats)
from ilmodel.stim import StimulusError


def readout_case(latency, window, ready=None, library=None):
    case = ReadoutCase("check", 1, ready or Ready("always", 0, 0), library)
    case.start({regs.READOUT: readout_value(latency, window)})
    return case


def sent(case):
    case.run()
    return [event for event in case.readout.events if not event.dropped]


def check_record_layout():
    raw = traffic.empty()
    raw[geo.HALO, geo.HALO + 1] = 0x0203
    raw[geo.HALO + geo.CORE - 1, geo.HALO + geo.CORE - 1] = 0x00FF
    status = np.zeros(geo.LINKS, dtype=np.int64)
    status[0], status[20], status[21], status[35] = 1, 4, 3, 2

    class Crossing:
        pass

    crossing = Crossing()
    crossing.raw, crossing.status, crossing.bcid = raw, status, 0xABC
    beats = record_beats(crossing, 2, 0x12345)
    assert beats[0] == 0xCB << 56 | 2 << 54 | 0xABC << 40 | 0x2345 << 24 | 2
    assert beats[1] == 1 | 4 << 60
    assert beats[2] == 3 | 2 << 42
    assert beats[3:7] == [1 << 1, 0, 0, 1 << 63]
    assert beats[7:] == [0x0203 | 0x00FF << 16]


def check_window_edges():
    raw = traffic.empty()
    outcome = {}
    for latency, window in ((4, 1), (4, 2), (5, 2), (30, 3)):
        case = readout_case(latency, window)
        case.slot(raw, fc=1)
        for number in range(1, 12):
            case.slot(raw, fc=ACCEPT if number == 10 else 0)
        case.close(raw, accepts=[window])
        (event,) = sent(case)
        outcome[latency, window] = event.error
        assert event.slot == 10 and event.window == window
    assert outcome == {(4, 1): False, (4, 2): True, (5, 2): False, (30, 3): True}


def check_window_before_restart():
    # slots 0 to 9 carry crossings, 10 to 15 drain and slot 16 starts again; the accept with
    # the crossing-zero and the ones after it read crossings of the first run, the accept in the
    # stop cycle takes no event number, and a window into the drain slots is in error
    raw = traffic.empty()
    case = readout_case(8, 2)
    case.slot(raw, fc=1)
    for number in range(1, 10):
        slot = case.slot(raw)
    case.apb_write(slot, 2, regs.CTRL, regs.CTRL_RESTART, err=0)
    for _ in range(6):
        case.idle_slot()
    case.idle_slot(fc=ACCEPT | 8 | 1)
    case.idle_slot(fc=ACCEPT)
    case.slot(raw, fc=1 | ACCEPT)
    for number in range(17, 30):
        case.slot(raw, fc=ACCEPT if number in (19, 22, 25) else 0)
    case.close(raw, accepts=[2] * 4)
    events = sent(case)
    assert [event.number for event in events] == [0, 1, 2, 3]
    assert [event.slot for event in events] == [16, 19, 22, 25]
    assert [event.error for event in events] == [False, True, True, False]
    assert [record.count for record in events[0].slots] == [8, 9]
    assert {record.segment for record in events[0].slots} == {0}
    assert case.readout.counter[RO_ACCEPT_COUNT] == 4


def check_drops_while_held():
    raw = traffic.empty()
    case = readout_case(6, 3, Ready("always", 95, 0))
    case.slot(raw, fc=1)
    for number in range(1, 90):
        case.slot(raw, fc=ACCEPT if number >= 10 and number % 3 == 1 else 0)
    case.close(raw)
    events = case.run().readout.events
    assert [event.number for event in events if event.dropped] == list(range(21, 27))
    assert case.readout.counter[RO_DROP_COUNT] == 6
    assert not any(event.after_drop for event in events)


def check_accepts_too_close():
    raw = traffic.empty()
    case = readout_case(6, 1)
    case.slot(raw, fc=1)
    for number in range(1, 20):
        case.slot(raw, fc=ACCEPT if number in (10, 12) else 0)
    case.close(raw)
    try:
        case.run()
    except StimulusError:
        return
    raise AssertionError("accepts two slots apart were accepted")


def check_library_frames_match_literal_frames():
    rng = np.random.default_rng(5)
    raws = [traffic.noise(rng, traffic.empty(), 0.2, top=6) for _ in range(4)]
    skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)

    library = Library(skew)
    for raw in raws:
        library.add(raw)
    by_library = readout_case(5, 2, library=library)
    by_library.skew = skew
    literal = readout_case(5, 2)
    literal.skew = skew
    for number in range(12):
        fc = (1 if number == 0 else 0) | (ACCEPT if number == 9 else 0)
        by_library.use(number % 4, fc=fc)
        literal.slot(raws[number % 4], fc=fc)
    by_library.close(use=0)
    literal.close(raws[0])
    first, second = sent(by_library), sent(literal)
    assert [event.beats for event in first] == [event.beats for event in second]
    assert first[0].beats[1] >> 24 & 0xFFFF == 4


def held_case(ready):
    raw = traffic.empty()
    case = readout_case(6, 3, ready)
    case.slot(raw, fc=1)
    for number in range(1, 80):
        case.slot(raw, fc=ACCEPT if number >= 10 and number % 3 == 1 else 0)
    return case, raw


def check_throttle_while_held():
    case, raw = held_case(Ready("always", 0, 0, scheduled=True, holds=((0, 101),)))
    for _ in range(12):
        case.slot(raw)
    slot = case.slot(raw)
    case.apb_write(slot, 2, regs.CTRL, regs.CTRL_RESTART, err=0)
    for _ in range(8):
        case.idle_slot()
    occupancy = case.stim.read(RO_OCCUPANCY)
    count = case.stim.read(RO_THROTTLE_COUNT)
    case.idle_slot()
    case.idle_slot()
    case.stim.idle(3000)
    case.readout.ready.drained = (len(case.stim.blocks()),)
    case.idle_slot()
    case.stim.end(24)
    readout = case.run().readout
    # accepts in slots 10, 13, ... reach 48 crossings with the 16th, in slot 55
    assert occupancy.data == 63 and [event.number for event in readout.events
                                     if event.dropped] == list(range(21, 24))
    slots = [slot.cycle for slot in readout.control.slots]
    assert readout.pinned(slots[55] + 1) == 0 and readout.pinned(slots[55] + 2) == 1
    assert count.data == sum(readout.pinned(cycle) for cycle in slots) == len(slots) - 56
    assert "hold 0 101" in readout.lines()


def check_drop_after_release():
    case, raw = held_case(Ready("always", 79, 0, scheduled=True))
    case.close(raw)
    events = case.run().readout.events
    # the accept in the release slot sees the derandomizer full, and one three slots after
    # the release could see it 22 beats emptier
    assert [event.number for event in events if event.dropped] == [21, 22, 23]
    case, raw = held_case(Ready("always", 76, 0, scheduled=True))
    case.close(raw)
    try:
        case.run()
    except StimulusError:
        return
    raise AssertionError("a drop that depends on the stream timing was decided")


def check_lost_record():
    beats = lost_beats(2, 0x1_2345)
    assert beats == [0xCB << 56 | 2 << 54 | 1 << 53 | 0x2345 << 24] + [0] * 6


def check_lossy_accepts():
    raw = traffic.empty()
    case = readout_case(6, 3, Ready("always", 0, 0, scheduled=True, lossy=True))
    case.slot(raw, fc=1)
    for number in range(1, 60):
        case.slot(raw, fc=ACCEPT if number in (10, 20, 21, 22, 40) else 0)
    case.readout.ready.drained = (35,)
    case.close(raw)
    events = case.run().readout.events
    # at L 6 every copy ends long before its rows are written again
    assert not any(event.dropped or event.may_drop for event in events)
    assert all(len(event.copy) == 1 and event.copy[0][3] == 0 for event in events)


def copy_case(slots, accepts, open_drops=()):
    records = [SlotRecord(100 + 9 * count, count, crossing, 0, False, 0, None, 0)
               for count, crossing in slots]
    events = []
    for number, slot in enumerate(accepts):
        window = [records[count] for count in range(slot - 480, slot - 477)]
        events.append(Event(number, 0, records[slot].cycle, slot, 480, 3, False, slots=window,
                            may_drop=number in open_drops))
    return CopySequence(records, []), events


def check_copy_sequence():
    # slots of nine cycles, writes in phases 0 to 3 and five free cycles a slot, so the
    # k-th of accepts in every slot reads the last row of its first window slot in slot
    # (12k + 3) // 5 after the first accept. That is after the write of slot s + 32 at
    # phase 3 of s + 35 from k = 25 on, and the same holds for the other two slots.
    sequence, events = copy_case([(count, True) for count in range(560)], range(490, 516))
    sequence.follow(events)
    assert [event.copy[0][3] for event in events] == [0] * 25 + [7]

    # with the fourth accept dropped the last one reads as the 25th and keeps its records
    sequence, events = copy_case([(count, True) for count in range(560)], range(490, 516),
                                 open_drops=(3,))
    sequence.follow(events)
    lost = {state: mask for state, _, _, mask in events[-1].copy}
    assert sorted(lost.values()) == [0, 7] and len(events[4].copy) == 2

    # a slot without a crossing writes nothing, so its row keeps the older crossing
    sequence, _ = copy_case([(count, count != 522) for count in range(560)], [])
    assert sequence.overwritten(10) is None
    assert sequence.overwritten(11) == 100 + 9 * 523 + 30


def check_copy_sequence_per_reset():
    # the writes of the first run neither take copy cycles nor lose records of the second
    records = [SlotRecord(100 + 9 * count, count, True, 0, False, 0, None, 0)
               for count in range(40)]
    records += [SlotRecord(1000 + 9 * count, count, True, 0, False, 0, None, 1)
                for count in range(10)]
    first = CopySequence(records, [0, 500], 1)
    second = CopySequence(records, [0, 500], 2)
    assert first.overwritten(0) is None and max(first.written) == 39
    assert max(second.written) == 9 and 100 + WRITE_FULL not in second.writes
    assert second.free(1000 + WRITE_FULL) == 1000 + WRITE_FULL + 4


def check_free_stream_at_reset():
    # events the slow sink has not taken by the reset are open, the later run is not
    raw = traffic.empty()
    case = readout_case(6, 1)
    case.slot(raw, fc=1)
    for number in range(1, 40):
        case.slot(raw, fc=ACCEPT if number in (10, 36, 39) else 0)
    case.stim.reset(5)
    case.slot(raw, fc=1 | ACCEPT)
    for number in range(1, 12):
        case.slot(raw, fc=ACCEPT if number == 10 else 0)
    case.close(raw, accepts=[1] * 5)
    case.run()
    lines = case.readout.lines()
    kinds = [line.split()[0] for line in lines if line.split()[0] in ("event", "reset_open")]
    assert kinds == ["event", "event", "reset_open", "event", "reset_open", "event", "event"]


def check_reduced_record_layout():
    geo.use(geo.REDUCED)
    try:
        raw = traffic.empty()
        raw[geo.HALO + 1, geo.HALO + 1] = 0x0105
        status = np.zeros(geo.LINKS, dtype=np.int64)
        status[8] = 2

        class Crossing:
            pass

        crossing = Crossing()
        crossing.raw, crossing.status, crossing.bcid = raw, status, 7
        beats = record_beats(crossing, 0, 3)
    finally:
        geo.use(geo.FULL)
    # every beat stays in place: four bitmap beats, core tower t = CORE * row + column
    assert len(beats) == 8 and beats[0] & 0x1FF == 1
    assert beats[1] == 2 << 24 and beats[2] == 0
    assert beats[3:7] == [1 << 3, 0, 0, 0] and beats[7] == 0x0105


def check_watermark_reset_per_build():
    values = {}
    for build in (geo.FULL, geo.REDUCED):
        geo.use(build)
        try:
            case = readout_case(100, 1)
            read = case.stim.read(RO_WATERMARK)
            case.stim.end(24)
            case.run()
            values[build.name] = read.data
        finally:
            geo.use(geo.FULL)
    assert values == {"full": 32 << 16 | 48, "reduced": 8 << 16 | 12}


def check_readout_read_in_block():
    raw = traffic.empty()
    case = readout_case(100, 1)
    slot = case.slot(raw, fc=1 | ACCEPT)
    mark = case.apb_read(slot, 0, RO_WATERMARK)
    slot = case.slot(raw)
    count = case.apb_read(slot, 0, RO_ACCEPT_COUNT)
    case.close(raw, accepts=[1])
    case.run()
    # one to seven wait states, so the read may complete from t(0) + 2 to t(0) + 8
    assert (mark.access, mark.latest) == (mark.setup + 2, mark.setup + 8)
    assert mark.data == 32 << 16 | 48 and count.data == 1

    # the same counter read in the block of the accept may see it before or after
    case = readout_case(100, 1)
    slot = case.slot(raw, fc=1 | ACCEPT)
    case.apb_read(slot, 0, RO_ACCEPT_COUNT)
    case.close(raw, accepts=[1])
    try:
        case.run()
    except StimulusError:
        pass
    else:
        raise AssertionError("a read that may meet the accept count was written")


def check_counter_clear_meets_accept():
    from ilmodel.monitor import Masked
    from ilmodel.readout import Readout

    # a clear completing at t(s) + 1 keeps the step of the accept, one at t(s) + 5 clears it,
    # and one in between leaves the read open between 0 and 1
    readout = Readout()
    readout.steps[RO_ACCEPT_COUNT] = [(101, 104)]
    for clear, wanted in ((100, 1), (101, 1), (105, 0)):
        readout.clears[RO_ACCEPT_COUNT] = [clear]
        assert readout.counter_value(120, RO_ACCEPT_COUNT) == wanted
    readout.clears[RO_ACCEPT_COUNT] = [103]
    value = readout.counter_value(120, RO_ACCEPT_COUNT)
    assert isinstance(value, Masked) and value.mask == 0xFFFF_FFFE and value.data == 0
    readout.clears[RO_ACCEPT_COUNT] = []
    assert readout.counter_value(100, RO_ACCEPT_COUNT) == 0
    assert readout.counter_value(105, RO_ACCEPT_COUNT) == 1
