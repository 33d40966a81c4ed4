import numpy as np

from ilmodel import geometry as geo
from ilmodel import regs, traffic
from ilmodel.gen_readout import ACCEPT, ReadoutCase, readout_value
from ilmodel.readout import RO_DROP_COUNT, Library, Ready, record_beats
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
