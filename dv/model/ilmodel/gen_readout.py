import os
from pathlib import Path

import numpy as np

from . import geometry as geo
from . import regs
from . import traffic
from .case import ALL_LINKS, Case
from .chip import ModelError
from .readout import (RO_ACCEPT_COUNT, RO_DROP_COUNT, RO_OCCUPANCY, RO_THROTTLE_COUNT,
                      RO_WATERMARK, RO_WINDOW_ERROR_COUNT, Library, LibrarySlot, Readout,
                      ReadoutModel, Ready, render, watermark_reset)

READOUT_TESTS = {}

ACCEPT = 4
ACCEPT_GAP = 40
LIBRARY_SIZE = 512
ORBIT = 3564
THROTTLE_PERCENT = 1
CI_CROSSINGS = 10_000

# a record is at most seven beats and 64 beats of codes
RECORD_BEATS = 7 + 64
READ_BACK = (RO_ACCEPT_COUNT, RO_DROP_COUNT, RO_WINDOW_ERROR_COUNT, RO_WATERMARK,
             regs.IRQ_STATUS)


def test(function):
    READOUT_TESTS[function.__name__] = function
    return function


def readout_value(latency, window):
    return (window & 0x3) << 16 | (latency & 0x1FF)


def crossings_wanted():
    """Run length: READOUT_CROSSINGS from the environment, the CI length otherwise."""
    text = os.environ.get("READOUT_CROSSINGS", "")
    return int(text) if text else CI_CROSSINGS


class ReadoutCase(Case):
    """A test case with the readout in the model and the stream lines in expect.txt."""

    def __init__(self, name, seed, ready, library=None, throttle=None):
        super().__init__(name, seed)
        self.readout = Readout(ready)
        self.library = library
        self.throttle = throttle

    def use(self, number, fc=0, comment=""):
        """A slot block whose frames are library crossing `number` at the library skews."""
        slot = LibrarySlot(fc=fc, comment=comment)
        self.stim.add(slot)
        self.bcid = 0 if fc & 1 else (self.bcid + 1) % 4096
        slot.use = number
        slot.bcid = self.bcid
        return slot

    def commit_window(self, slot, latency, window, phase=1):
        """READOUT written and a commit requested in one block, for a resync later."""
        self.apb_write(slot, phase, regs.READOUT, readout_value(latency, window), err=0)
        self.apb_write(slot, phase + 2, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)

    def drain_cycles(self, accepts, pattern):
        """Idle cycles after the slot stops, enough for the events still held to leave."""
        held = min(sum(1 + RECORD_BEATS * window for window in accepts),
                   4 * geo.DERAND_EVENTS * (1 + RECORD_BEATS))
        factor = {"always": 1, "random": 3, "stall": 20}[pattern]
        return 200 + factor * held

    def close(self, raw=None, links=ALL_LINKS, accepts=(), use=None):
        """Last crossing with a restart, six drain slots, the stream drained, reads, end."""
        if use is not None:
            slot = self.use(use, comment="last crossing, restart")
        else:
            slot = self.slot(raw, links=links, comment="last crossing, restart")
        self.apb_write(slot, 2, regs.CTRL, regs.CTRL_RESTART, err=0)
        for _ in range(6):
            self.idle_slot(comment="drain")
        self.stim.idle(self.drain_cycles(accepts, self.readout.ready.pattern))
        for address in READ_BACK:
            self.stim.read(address)
        self.stim.end(24)

    def run(self):
        self.model = ReadoutModel(self.stim, self.readout, self.library).run()
        for access, err in self.intents:
            if access.err != err:
                raise ModelError(f"{self.name}: the write of {regs.name(access.addr)} at cycle "
                                 f"{access.access} was meant to give pslverr {err}, the model "
                                 f"gives {access.err}")
        return self.model

    def write(self, folder):
        folder = Path(folder)
        folder.mkdir(parents=True, exist_ok=True)
        if self.model is None:
            self.run()
        header = [f"# test {self.name}, seed {self.seed}, written by ilmodel.gen"]
        (folder / "stim.txt").write_text("\n".join(header) + "\n"
                                         + render(self.stim, self.library))
        lines = header + [f"note {self.name}: {len(self.model.crossings)} crossings"]
        lines += [f"note {text}" for text in self.notes]
        lines.append(f"note {self.readout.summary()}")
        lines += self.model.obj_lines()
        lines += self.readout.lines()
        if self.throttle is not None:
            lines.append(f"throttle {self.throttle}")
        (folder / "expect.txt").write_text("\n".join(lines) + "\n")


def accept_gaps(rng, count):
    """Gaps of at least three slots with a mean of ACCEPT_GAP, from a geometric distribution."""
    return 2 + rng.geometric(1 / (ACCEPT_GAP - 2), count)


def full_core(rng, raw):
    """Every core tower nonzero: empty core towers get a small EM or HAD code."""
    core = raw[geo.HALO:geo.HALO + geo.CORE, geo.HALO:geo.HALO + geo.CORE]
    empty = core == 0
    em = rng.integers(1, 4, core.shape)
    had = rng.integers(0, 3, core.shape)
    core[empty] = (had[empty] << 8 | em[empty]).astype(np.uint32)
    return raw


def acceptance(name, seed, full_occupancy):
    """The acceptance run: Poisson accepts, W of 1 to 3 by commits, library physics crossings."""
    # gen imports this module for its test table, so its generators are imported at run time
    from . import gen

    crossings = crossings_wanted()
    # at full occupancy and W = 3 a sink ready half of the time takes fewer beats than the
    # accepts bring, so that run has a sink that is always ready
    ready = Ready("always" if full_occupancy else "random", 0, 0)
    rng = np.random.default_rng(seed)
    library = Library(np.arange(geo.LINKS) % (geo.MAX_SKEW + 1))
    case = ReadoutCase(name, seed, ready, library,
                       throttle=None if full_occupancy else THROTTLE_PERCENT)
    case.rng = rng
    for number in range(LIBRARY_SIZE):
        raw = gen.physics_crossing(rng, number)
        library.add(full_core(rng, raw) if full_occupancy else raw)

    latency = 100
    settings = gen.menu_settings(rng)
    settings[regs.READOUT] = readout_value(latency, 1)
    case.start(settings)
    case.skew = library.skew

    # W steps through 1, 2, 3 and back, one commit per step
    steps = 12
    changes = {int(block): 1 + (index + 1) % 3 for index, block in
               enumerate(np.linspace(crossings // steps, crossings - 200, steps - 1))}
    resyncs = {}
    gaps = iter(accept_gaps(rng, crossings))
    next_accept = latency + 4
    accepts = []
    for number in range(crossings):
        fc = 1 if number % ORBIT == 0 else 0
        if number == next_accept:
            fc |= ACCEPT
            next_accept += int(next(gaps))
        if number in resyncs:
            fc |= 2
        slot = case.use(int(rng.integers(0, LIBRARY_SIZE)), fc=fc)
        if number in changes:
            case.commit_window(slot, latency, changes[number])
            resyncs[number + 2] = changes[number]
        if fc & ACCEPT:
            accepts.append(3)
    case.notes.append(f"{crossings} crossings from a library of {LIBRARY_SIZE}, accepts every "
                      f"{ACCEPT_GAP} crossings on average and at least 3 apart, L {latency}, "
                      f"W 1 to 3 by commits, ready {ready.pattern}")
    case.close(use=int(rng.integers(0, LIBRARY_SIZE)), accepts=accepts)
    return case


@test
def readout():
    return acceptance("readout", 101, full_occupancy=False)


@test
def readout_full_occupancy():
    return acceptance("readout_full_occupancy", 102, full_occupancy=True)


def traffic_slot(case, rng, fc=0, comment=""):
    from . import gen
    return case.slot(gen.moderate(rng), fc=fc, comment=comment)


class Plan:
    """Accepts and commits of a short test, placed by slot count from the crossing-zero."""

    def __init__(self, case, rng):
        self.case = case
        self.rng = rng
        self.accepts = []
        self.count = 0

    def run_to(self, count, accept_every=None, first=None):
        """Crossings up to slot count `count`, with accepts every few slots from `first`."""
        while self.count < count:
            fc = 0
            if accept_every and self.count >= first and (self.count - first) % accept_every == 0:
                fc |= ACCEPT
            self.crossing(fc)

    def crossing(self, fc=0, comment=""):
        slot = traffic_slot(self.case, self.rng, fc=fc, comment=comment)
        if fc & ACCEPT:
            self.accepts.append(3)
        self.count += 1
        return slot

    def commit(self, latency, window, comment=""):
        """READOUT written and committed by a resync in the next slot, in force from the one
        after."""
        slot = self.crossing(comment=comment or f"READOUT L {latency} W {window}")
        self.case.commit_window(slot, latency, window)
        self.crossing(fc=2, comment="resync")


@test
def readout_orbit():
    from . import gen

    case = ReadoutCase("readout_orbit", 103, Ready("random", 0, 0))
    rng = case.rng
    settings = gen.menu_settings(rng)
    settings[regs.READOUT] = readout_value(10, 3)
    case.start(settings)
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    plan = Plan(case, rng)

    # accepts right after the start: windows before it are in error
    plan.crossing(fc=1 | ACCEPT, comment="crossing-zero and accept, window before the start")
    plan.run_to(3)
    plan.crossing(fc=ACCEPT, comment="window before the start")
    plan.run_to(9)
    plan.crossing(fc=ACCEPT, comment="window from slot -1 to 1")
    plan.run_to(12)
    plan.crossing(fc=ACCEPT, comment="window from slot 2 to 4")
    plan.run_to(30, accept_every=6, first=15)

    # orbits of 25, 7 and 7 crossings, accepts within L crossings after each reload
    zeros = (30, 55, 62, 69)
    while plan.count < 90:
        fc = 1 if plan.count in zeros else 0
        if plan.count in (32, 36, 40, 57, 60, 64, 67, 71, 74, 77):
            fc |= ACCEPT
        plan.crossing(fc=fc, comment="crossing-zero" if fc & 1 else "")
    case.notes.append("crossing-zeros at slots " + " ".join(map(str, zeros)))

    # window edges: s - x from 4 to 480 is in range
    for latency, window in ((4, 1), (5, 2), (4, 2), (3, 1)):
        plan.commit(latency, window)
        plan.run_to(plan.count + 4)
        plan.crossing(fc=ACCEPT, comment=f"accept with L {latency} W {window}")
        plan.run_to(plan.count + 3)
    plan.commit(10, 3)
    plan.run_to(485, accept_every=40, first=plan.count + 2)
    for latency, window in ((480, 1), (480, 2), (481, 1), (479, 2)):
        plan.commit(latency, window)
        plan.run_to(plan.count + 4)
        plan.crossing(fc=ACCEPT, comment=f"accept with L {latency} W {window}")
        plan.run_to(plan.count + 3)

    # restart: accepts in the drain read their windows, windows into drain slots are in error
    plan.commit(6, 3)
    plan.run_to(plan.count + 10)
    slot = plan.crossing(comment="restart")
    case.apb_write(slot, 3, regs.CTRL, regs.CTRL_RESTART, err=0)
    case.idle_slot(fc=ACCEPT, comment="drain 1, accept, window before the restart")
    case.idle_slot(comment="drain 2")
    case.idle_slot(comment="drain 3")
    case.idle_slot(fc=ACCEPT, comment="drain 4, accept, window ends at the restart slot")
    case.idle_slot(comment="drain 5")
    case.idle_slot(comment="drain 6")
    case.idle_slot(comment="stop, waiting")
    case.idle_slot(comment="waiting")
    plan.accepts += [3, 3]
    restart = plan.count + 6
    plan.count = restart
    plan.crossing(fc=1 | ACCEPT, comment="crossing-zero and accept after the restart")
    plan.run_to(restart + 3)
    plan.crossing(fc=ACCEPT, comment="window in the drain")
    plan.run_to(restart + 6)
    plan.crossing(fc=ACCEPT, comment="window from the new crossing-zero")
    plan.run_to(restart + 30, accept_every=5, first=restart + 10)
    plan.accepts += [3] * 3
    case.close(gen.moderate(rng), accepts=plan.accepts)
    return case


def mark_links(raw, links):
    """A nonzero tower in every payload word of the given links, so their zeroing shows."""
    for link in links:
        for word in range(1, 9):
            row, column = geo.link_rows(link)[0], geo.link_column(link, word)
            if column < geo.COLS and raw[row, column] == 0:
                raw[row, column] = traffic.tower(1, 1)
    return raw


@test
def readout_links():
    from . import gen

    case = ReadoutCase("readout_links", 104, Ready("always", 0, 0))
    rng = case.rng
    settings = gen.menu_settings(rng)
    settings[regs.READOUT] = readout_value(6, 3)
    settings[regs.link_mask(1)] = 1 << (35 - 32)
    case.start(settings)
    case.skew = np.arange(geo.LINKS) % (geo.MAX_SKEW + 1)
    case.notes.append("link L has skew L mod 9, link 35 masked from the start, accepts every "
                      "9 slots from slot 8 with L 6 and W 3 read slots 2, 3 and 4 of every 9")

    # links 2, 5, 15, 27 and 33 carry core rows, and their faults fall in read slots
    total = 150
    zeros = (0, 40, 80, 120)
    faults = {}

    def at(number, action):
        faults.setdefault(number, []).append(action)

    def crc_error(link):
        return lambda slot: setattr(case.frame(slot, link), "crcxor", 0x1021)

    def bcid_error(link):
        return lambda slot: setattr(case.frame(slot, link), "bcid", case.frame(slot, link).bcid ^ 4)

    for number in (11, 12, 30, 57, 93):
        at(number, crc_error(2))
    for number in (13, 31, 58, 94):
        at(number, bcid_error(15))
    at(39, crc_error(27))
    at(39, bcid_error(27))

    # link 33 breaks in mid-frame, is silent and comes back at the crossing-zero of slot 80
    at(47, lambda slot: setattr(case.frame(slot, 33), "gaps", (4, 5)))
    for number in range(48, 80):
        at(number, lambda slot: case.drop(slot, 33))

    # link 5 masked and link 35 unmasked by a commit, link 35 is down until slot 120
    def mask_change(slot):
        case.apb_write(slot, 1, regs.link_mask(0), 1 << 5, err=0)
        case.apb_write(slot, 3, regs.link_mask(1), 0, err=0)
        case.apb_write(slot, 5, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
    at(96, mask_change)

    accepts = []
    for number in range(total):
        fc = (1 if number in zeros else 0) | (2 if number == 98 else 0)
        if number >= 8 and (number - 8) % 9 == 0:
            fc |= ACCEPT
            accepts.append(3)
        raw = mark_links(gen.moderate(rng), (2, 5, 15, 27, 33, 35))
        slot = case.slot(raw, fc=fc, comment="crossing-zero" if fc & 1 else "")
        for action in faults.get(number, ()):
            action(slot)
    case.close(gen.moderate(rng), accepts=accepts)
    return case


@test
def readout_resync():
    from . import gen

    # the stream is held until block 120, which is slot count 120 after the crossing-zero
    case = ReadoutCase("readout_resync", 105, Ready("always", 120, 0))
    rng = case.rng
    settings = gen.menu_settings(rng)
    settings[regs.READOUT] = readout_value(20, 2)
    case.start(settings)
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    plan = Plan(case, rng)

    # occupancy after the accepts: 10 at W 2 (the last in the resync slot), 25 at W 3, 30 at
    # W 0 read as 1, 63 at W 3, then a W 3 event is dropped, a W 1 event fits exactly and the
    # next W 1 event is dropped
    commits = {40: (12, 3), 57: (8, 0), 72: (30, 3), 108: (5, 1)}
    accepts = {29, 32, 35, 38, 41, 44, 47, 50, 53, 56, 59, 62, 65, 68, 71, 107, 110, 113, 300}
    accepts |= set(range(74, 105, 3))
    while plan.count < 310:
        count = plan.count
        fc = ACCEPT if count in accepts else 0
        if count == 0:
            fc |= 1
        if count - 1 in commits:
            fc |= 2
        slot = plan.crossing(fc=fc, comment="resync" if fc & 2 else "")
        if count in commits:
            case.commit_window(slot, *commits[count])
    case.notes.append("commits of READOUT with accepts held in the derandomizer, an accept in "
                      "the slot of the resync, W 0, a full derandomizer, stream held until "
                      f"block {case.readout.ready.block}")
    case.close(gen.moderate(rng), accepts=plan.accepts)
    return case


@test
def readout_reset():
    from . import gen

    # ten beats before the reset, so it comes in the middle of the first event
    case = ReadoutCase("readout_reset", 106, Ready("always", 61, 10))
    rng = case.rng
    settings = gen.menu_settings(rng)
    settings[regs.READOUT] = readout_value(10, 3)
    case.start(settings)
    plan = Plan(case, rng)
    plan.crossing(fc=1, comment="crossing-zero")
    plan.run_to(25, accept_every=3, first=15)
    plan.run_to(60)
    case.stim.reset(5)
    case.notes.append("reset with three events held and the stream stalled after ten beats")

    # crossing-zero, accept and an APB setup phase in the first cycle after reset, and the
    # window committed again since reset restored READOUT
    plan.count = 0
    slot = plan.crossing(fc=1 | ACCEPT, comment="first cycle after reset")
    case.apb_read(slot, 0, regs.ID, regs.CHIP_ID, 0)
    case.apb_read(slot, 2, regs.STATUS, regs.STATUS_RUNNING, 0)
    plan.run_to(3)
    plan.commit(10, 3)
    plan.run_to(40, accept_every=4, first=16)
    case.close(gen.moderate(rng), accepts=plan.accepts)
    return case


@test
def readout_reset_access():
    from . import gen

    # the first event is cut after `beats` beats with three more held behind it, and the stream
    # is free again from the second block after the reset
    full = geo.CURRENT is geo.FULL
    latency, window, beats = (10, 3, 10) if full else (4, 1, 5)
    case = ReadoutCase("readout_reset_access", 111, Ready("always", 62, beats))
    rng = case.rng
    settings = gen.menu_settings(rng)
    settings[regs.READOUT] = readout_value(latency, window)
    case.start(settings)
    written = marks(2 * window, window)
    case.stim.write(RO_WATERMARK, written)
    case.stim.read(RO_WATERMARK, written, 0)
    plan = Plan(case, rng)
    plan.crossing(fc=1, comment="crossing-zero")
    plan.run_to(25, accept_every=3, first=15)
    plan.run_to(60)
    case.stim.reset(5)
    case.notes.append(f"reset with the stream stalled after {beats} beats of the first of four "
                      f"events, throttle high with marks H {2 * window} and Lw {window}")

    # crossing-zero, accept and a readout read in the first cycle after reset, then the
    # counters of that accept once they have settled
    plan.count = 0
    slot = plan.crossing(fc=1 | ACCEPT, comment="first cycle after reset")
    case.apb_read(slot, 0, RO_WATERMARK, watermark_reset(), 0)
    slot = plan.crossing()
    case.apb_read(slot, 0, RO_ACCEPT_COUNT, 1, 0)
    slot = plan.crossing()
    case.apb_read(slot, 0, RO_WINDOW_ERROR_COUNT, 1, 0)
    slot = plan.crossing()
    case.apb_read(slot, 0, RO_DROP_COUNT, 0, 0)
    plan.commit(latency, window)
    plan.run_to(40, accept_every=4, first=16)
    case.close(gen.moderate(rng), accepts=plan.accepts)
    return case


# stream held and released at known blocks

def blocks(case):
    return len(case.stim.blocks())


def marks(high, low):
    return low << 16 | high


def waiting_blocks(case, count, comment="waiting"):
    for _ in range(count):
        case.idle_slot(comment=comment)


def stop_slot(case, rng):
    """Last crossing with a restart and the six drain slots, after which the slot waits."""
    slot = traffic_slot(case, rng, comment="last crossing, restart")
    case.apb_write(slot, 2, regs.CTRL, regs.CTRL_RESTART, err=0)
    for _ in range(6):
        case.idle_slot(comment="drain")


def release(case, accepts, comment):
    """The stream released in a waiting block, drained, and a block by which it must be."""
    ready = case.readout.ready
    first = blocks(case)
    if not ready.block:
        ready.block = first
    else:
        ready.holds = ready.holds[:-1] + ((ready.holds[-1][0], first),)
    waiting_blocks(case, 2, comment)
    case.stim.idle(case.drain_cycles(accepts, "always"))
    ready.drained = ready.drained + (blocks(case),)
    waiting_blocks(case, 2, "stream drained")


@test
def readout_throttle():
    from . import gen

    if geo.CURRENT is not geo.FULL:
        return throttle_reduced()
    case = ReadoutCase("readout_throttle", 107, Ready("always", 0, 0, scheduled=True))
    rng = case.rng
    settings = gen.menu_settings(rng)
    settings[regs.READOUT] = readout_value(10, 3)
    case.start(settings)
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    plan = Plan(case, rng)

    # stream held from the start, so throttle rises with the 16th of 21 accepts at W 3 and a
    # window error then fits as the 64th crossing between two drops
    accepts = set(range(12, 73, 3)) | {75, 81, 91}
    commits = {77: (3, 1), 85: (10, 1)}
    while plan.count < 96:
        if plan.count in commits:
            plan.commit(*commits[plan.count])
            continue
        fc = (1 if plan.count == 0 else 0) | (ACCEPT if plan.count in accepts else 0)
        plan.crossing(fc=fc, comment="crossing-zero" if fc & 1 else "")
    stop_slot(case, rng)
    waiting_blocks(case, 2, "waiting, stream held")
    for address in (RO_OCCUPANCY, RO_THROTTLE_COUNT, RO_ACCEPT_COUNT, RO_DROP_COUNT,
                    RO_WINDOW_ERROR_COUNT, RO_WATERMARK, regs.IRQ_STATUS):
        case.stim.read(address)
    case.stim.write(RO_THROTTLE_COUNT, 0)
    case.stim.read(RO_THROTTLE_COUNT)

    # marks moved while 64 crossings are held
    for high, low in ((100, 40), (100, 64), (64, 10), (65, 64), (48, 32)):
        case.stim.write(RO_WATERMARK, marks(high, low))
        case.stim.read(RO_WATERMARK)
        waiting_blocks(case, 2, f"marks H {high} Lw {low}")
    release(case, plan.accepts, "waiting, stream released")
    for address in (RO_OCCUPANCY, RO_THROTTLE_COUNT):
        case.stim.read(address)

    # marks H 6 and Lw 3 at W 1, stream held again from the crossing-zero
    case.stim.write(RO_WATERMARK, marks(6, 3))
    case.readout.ready.holds = ((blocks(case), None),)
    plan.count = 0
    accepts = set(range(12, 30, 3))
    while plan.count < 40:
        fc = (1 if plan.count == 0 else 0) | (ACCEPT if plan.count in accepts else 0)
        plan.crossing(fc=fc, comment="crossing-zero" if fc & 1 else "")
    stop_slot(case, rng)
    waiting_blocks(case, 2, "waiting, stream held")
    for address in (RO_OCCUPANCY, RO_THROTTLE_COUNT, RO_ACCEPT_COUNT, RO_DROP_COUNT):
        case.stim.read(address)
    release(case, [1] * len(accepts), "waiting, stream released")
    for address in (RO_OCCUPANCY, RO_THROTTLE_COUNT, RO_WATERMARK):
        case.stim.read(address)
    case.stim.end(24)
    case.notes.append("stream held from the start, 64 crossings held with drops, marks moved "
                      "while waiting, then marks H 6 and Lw 3 at W 1 with the stream held "
                      "again")
    return case


def throttle_reduced():
    """The reduced build, where only L 4 and W 1 read a window and every event counts one
    crossing, with the marks at their reset values of 12 and 8."""
    from . import gen

    case = ReadoutCase("readout_throttle", 107, Ready("always", 0, 0, scheduled=True))
    rng = case.rng
    settings = gen.menu_settings(rng)
    settings[regs.READOUT] = readout_value(4, 1)
    case.start(settings)
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    plan = Plan(case, rng)
    capacity = 4 * geo.DERAND_EVENTS
    high, low = watermark_reset() & 0xFF, watermark_reset() >> 16

    # stream held from the start, throttle rises with the accept that makes 12 crossings, and
    # a window error fills the last place between the 15th kept accept and a drop
    accepts = set(range(6, 6 + 3 * (capacity - 1), 3)) | {54, 60, 66}
    commits = {50: (3, 1), 56: (4, 1)}
    while plan.count < 70:
        if plan.count in commits:
            plan.commit(*commits[plan.count])
            continue
        fc = (1 if plan.count == 0 else 0) | (ACCEPT if plan.count in accepts else 0)
        plan.crossing(fc=fc, comment="crossing-zero" if fc & 1 else "")
    stop_slot(case, rng)
    waiting_blocks(case, 2, "waiting, stream held")
    for address in (RO_OCCUPANCY, RO_THROTTLE_COUNT, RO_ACCEPT_COUNT, RO_DROP_COUNT,
                    RO_WINDOW_ERROR_COUNT, RO_WATERMARK, regs.IRQ_STATUS):
        case.stim.read(address)
    case.stim.write(RO_THROTTLE_COUNT, 0)
    case.stim.read(RO_THROTTLE_COUNT)
    waiting_blocks(case, 2, "waiting, stream held")
    release(case, plan.accepts, "waiting, stream released")
    for address in (RO_OCCUPANCY, RO_THROTTLE_COUNT):
        case.stim.read(address)

    # only H written, so Lw keeps its reset value: throttle falls with 8 crossings held when H
    # moves above them and holds with 9
    case.readout.ready.holds = ((blocks(case), None),)
    plan.count = 0
    accepts = set(range(6, 6 + 3 * low, 3))
    while plan.count < 6 + 3 * low:
        fc = (1 if plan.count == 0 else 0) | (ACCEPT if plan.count in accepts else 0)
        plan.crossing(fc=fc, comment="crossing-zero" if fc & 1 else "")
    stop_slot(case, rng)
    waiting_blocks(case, 2, f"waiting, {low} crossings held")
    for mark in (low, low + 1, low):
        case.stim.write(RO_WATERMARK, mark, 0x1)
        case.stim.read(RO_WATERMARK)
        waiting_blocks(case, 2, f"H {mark} written alone")
    plan.count = 0
    while plan.count < 12:
        fc = (1 if plan.count == 0 else 0) | (ACCEPT if plan.count == 6 else 0)
        plan.crossing(fc=fc, comment="crossing-zero" if fc & 1 else "")
    stop_slot(case, rng)
    waiting_blocks(case, 2, f"waiting, {low + 1} crossings held")
    case.stim.write(RO_WATERMARK, low + 2, 0x1)
    case.stim.read(RO_WATERMARK)
    waiting_blocks(case, 2, f"H {low + 2} written alone")
    case.stim.read(RO_OCCUPANCY)
    release(case, [1] * (len(accepts) + 1), "waiting, stream released")
    for address in (RO_OCCUPANCY, RO_THROTTLE_COUNT, RO_WATERMARK):
        case.stim.read(address)
    case.stim.end(24)
    case.notes.append(f"reduced build, marks H {high} and Lw {low} from reset, stream held from "
                      f"the start with {capacity} crossings held and drops, released, then "
                      f"{low} and {low + 1} crossings held with only H written")
    return case


@test
def readout_midrun():
    from . import gen

    case = ReadoutCase("readout_midrun", 108, Ready("always", 0, 0, scheduled=True))
    rng = case.rng
    settings = gen.menu_settings(rng)
    settings[regs.READOUT] = readout_value(10, 3)
    case.start(settings)
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    plan = Plan(case, rng)

    # the accepts right after each release still find the derandomizer full
    first_hold, first_release, second_hold, second_release = 50, 120, 400, 480
    accepts = {12, 20, 28}
    accepts |= set(range(first_hold + 2, first_hold + 68, 3))
    accepts |= set(range(first_release, first_release + 22, 3))
    accepts |= set(range(second_hold + 2, second_hold + 72, 3))
    accepts |= {second_release, second_release + 3}
    # the first events held carry every core tower, so they leave slowly after the release
    heavy = range(first_hold - 8, first_hold + 10)
    while plan.count < second_release + 12:
        count = plan.count
        fc = (1 if count == 0 else 0) | (ACCEPT if count in accepts else 0)
        raw = gen.moderate(rng)
        if count in heavy:
            raw = full_core(rng, raw)
        case.slot(raw, fc=fc, comment="crossing-zero" if fc & 1 else "")
        if fc & ACCEPT:
            plan.accepts.append(3)
        plan.count += 1
    case.readout.ready.holds = ((first_hold, first_release), (second_hold, second_release))
    case.readout.ready.drained = (first_hold, second_hold)
    stop_slot(case, rng)
    case.stim.idle(case.drain_cycles(plan.accepts, "always"))
    case.readout.ready.drained += (blocks(case),)
    waiting_blocks(case, 2, "stream drained")
    for address in (RO_OCCUPANCY, RO_ACCEPT_COUNT, RO_DROP_COUNT, RO_WINDOW_ERROR_COUNT,
                    regs.IRQ_STATUS):
        case.stim.read(address)
    case.stim.end(24)
    case.notes.append(f"stream free, held over slots {first_hold} to {first_release - 1} and "
                      f"{second_hold} to {second_release - 1}, accepts at W 3 fill the "
                      "derandomizer in each hold and go on after the release")
    return case


@test
def readout_inject():
    from . import gen
    from . import monitor as mon
    from .gen_monitor import TEST_PULSE, random_pattern

    case = ReadoutCase("readout_inject", 109, Ready("always", 0, 0))
    rng = case.rng
    settings = gen.menu_settings(rng)
    settings[regs.READOUT] = readout_value(8, 3)
    settings[regs.link_mask(0)] = 1 << 9
    case.start(settings)
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    silent = [link for link in range(geo.LINKS) if link != 22]

    def write_pattern(words):
        for word in range(8):
            for link in range(geo.LINKS):
                case.stim.write(mon.pattern(word, link), int(words[link, word]))

    # every link injected on every crossing, link 9 masked and link 22 silent
    write_pattern(random_pattern(rng))
    case.stim.write(mon.inject_select(0), 0xFFFF_FFFF)
    case.stim.write(mon.inject_select(1), 0xF)
    case.stim.write(mon.INJECT_CTRL, mon.INJECT_ENABLE | mon.INJECT_EVERY)
    accepts = []
    for number in range(40):
        fc = (1 if number == 0 else 0) | (ACCEPT if number >= 10 and number % 5 == 0 else 0)
        case.slot(gen.moderate(rng), fc=fc, links=silent)
        if fc & ACCEPT:
            accepts.append(3)
    stop_slot(case, rng)
    case.stim.write(mon.INJECT_CTRL, 0)
    case.stim.idle(40)

    # half of the links on test pulses only, so windows mix injected and plain crossings
    write_pattern(random_pattern(rng))
    case.stim.write(mon.inject_select(0), 0x5555_5555)
    case.stim.write(mon.inject_select(1), 0x5)
    case.stim.write(mon.INJECT_CTRL, mon.INJECT_ENABLE)
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    for number in range(50):
        fc = 1 if number == 0 else (TEST_PULSE if number % 4 == 1 else 0)
        if number >= 10 and number % 4 == 3:
            fc |= ACCEPT
            accepts.append(3)
        case.slot(gen.moderate(rng), fc=fc, links=silent)
    case.notes.append("injection of every link on every crossing, then of half of the links on "
                      "test pulses, link 9 masked and link 22 silent, L 8 and W 3")
    case.close(gen.moderate(rng), links=silent, accepts=accepts)
    return case


def lossy_case(name, seed, readout):
    """A case with a scheduled sink that is always ready and accepts closer than three slots."""
    from . import gen

    case = ReadoutCase(name, seed, Ready("always", 0, 0, scheduled=True, lossy=True))
    settings = gen.menu_settings(case.rng)
    settings[regs.READOUT] = readout
    case.start(settings)
    case.skew = case.rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    return case


def lossy_slot(case, fc, light):
    """A crossing, nearly empty where a window reads it, so that the stream keeps up with the
    copy and the derandomizer fills with windows not yet copied."""
    from . import gen

    if light:
        raw = traffic.noise(case.rng, traffic.empty(), 0.004, top=3)
    else:
        raw = gen.moderate(case.rng)
    comment = "crossing-zero" if fc & 1 else "resync" if fc & 2 else ""
    return case.slot(raw, fc=fc, comment=comment)


def lossy_close(case, accepts, drained):
    case.readout.ready.drained = drained
    stop_slot(case, case.rng)
    case.stim.idle(case.drain_cycles(accepts, "always"))
    case.readout.ready.drained += (blocks(case),)
    waiting_blocks(case, 2, "stream drained")
    for address in (RO_OCCUPANCY, RO_ACCEPT_COUNT, RO_WINDOW_ERROR_COUNT):
        case.stim.read(address)
    case.stim.end(24)


@test
def readout_lost():
    case = lossy_case("readout_lost", 110, readout_value(480, 3))

    # accepts in every slot at L 480 and W 3 read rows that are written again 32 slots later
    burst = range(490, 530)
    spaced = range(650, 700, 10)
    light = range(burst[0] - 480, burst[-1] - 477)
    accepts = []
    for count in range(spaced[-1] + 6):
        fc = 1 if count == 0 else 0
        if count in burst or count in spaced:
            fc |= ACCEPT
            accepts.append(3)
        lossy_slot(case, fc, count in light)
    lossy_close(case, accepts, (640,))
    case.notes.append(f"accepts in slots {burst[0]} to {burst[-1]} at L 480 and W 3, which "
                      "lose records and drop events, then accepts every 10 slots from slot "
                      f"{spaced[0]} after the stream has drained")
    return case


@test
def readout_lost_mix():
    case = lossy_case("readout_lost_mix", 111, readout_value(480, 1))

    # W 1 in every slot keeps up with the copy, W 2 in every slot and W 3 one and two slots
    # apart fall behind by three rows a slot until records are lost. Early in the W 3 run,
    # L 481 puts three windows in error, which are kept but take no copy cycles.
    single = set(range(490, 510))
    double = set(range(520, 590))
    triple = {count for count in range(710, 815) if (count - 710) % 3 != 2}
    spaced = set(range(920, 970, 10))
    commits = {512: (480, 2), 700: (480, 3), 719: (481, 3), 726: (480, 3)}
    windows = {}
    for counts, window in ((single, 1), (double, 2), (triple, 3), (spaced, 3)):
        windows.update({count: window for count in counts})
    for count in (719, 720, 726, 727):
        windows.pop(count, None)
    light = {count - 480 + offset for count, window in windows.items()
             for offset in range(window)}
    accepts = []
    resync = None
    for count in range(max(spaced) + 6):
        fc = 1 if count == 0 else 0
        if count in windows:
            fc |= ACCEPT
            accepts.append(windows[count])
        if count == resync:
            fc |= 2
        slot = lossy_slot(case, fc, count in light)
        if count in commits:
            case.commit_window(slot, *commits[count])
            resync = count + 1
    lossy_close(case, accepts, (700, 910))
    case.notes.append("L 480, accepts in every slot at W 1 and then W 2, W 3 one and two "
                      "slots apart with three windows in error at L 481 early on, then every "
                      "10 slots after the stream has drained")
    return case


@test
def readout_lost_restart():
    case = lossy_case("readout_lost_restart", 123, readout_value(480, 3))

    # a burst at L 480 and W 3 through a restart: accepts go on in the drain slots, which write
    # no row, and the crossings after the next crossing-zero write the rows of windows still
    # being copied
    restart = 560
    burst = range(restart - 70, restart + 7)
    light = range(burst[0] - 480, burst[-1] - 477)
    accepts = []
    for count in range(restart + 1):
        fc = (1 if count == 0 else 0) | (ACCEPT if count in burst else 0)
        slot = lossy_slot(case, fc, count in light)
        if count in burst:
            accepts.append(3)
    case.apb_write(slot, 2, regs.CTRL, regs.CTRL_RESTART, err=0)
    for count in range(restart + 1, restart + 7):
        case.idle_slot(fc=ACCEPT, comment="drain, accept")
        accepts.append(3)
    waiting_blocks(case, 2)
    for count in range(60):
        lossy_slot(case, 1 if count == 0 else 0, False)
    lossy_close(case, accepts, ())
    case.notes.append(f"accepts in every slot from slot {burst[0]} at L 480 and W 3, a restart "
                      f"requested in slot {restart} with an accept in each of its six drain "
                      "slots, two waiting blocks, then 60 crossings from a crossing-zero")
    return case


@test
def readout_lost_reset():
    case = lossy_case("readout_lost_reset", 124, readout_value(480, 3))

    # a burst at L 480 and W 3 up to a reset, with records lost, drops decided by the stream and
    # copies pending at the reset, then the same again from the first cycle after it
    burst = range(490, 570)
    light = range(burst[0] - 480, burst[-1] - 477)
    accepts = []
    last = burst[-1]
    for count in range(last + 1):
        fc = (1 if count == 0 else 0) | (ACCEPT if count in burst else 0)
        if count == last:
            case.slot(None, fc=fc, comment="no frames, reset follows")
        else:
            lossy_slot(case, fc, count in light)
        if count in burst:
            accepts.append(3)
    case.stim.reset(5)

    burst = range(490, 530)
    light = range(burst[0] - 480, burst[-1] - 477)
    for count in range(burst[-1] + 40):
        fc = (1 if count == 0 else 0) | (ACCEPT if count in burst else 0) | (2 if count == 2 else 0)
        slot = lossy_slot(case, fc, count in light)
        if count == 1:
            case.commit_window(slot, 480, 3)
        if count in burst:
            accepts.append(3)
    lossy_close(case, accepts, ())
    case.notes.append("accepts in every slot from slot 490 to 569 at L 480 and W 3, a reset "
                      "after slot 569, then from the first cycle after it a crossing-zero, READOUT "
                      "committed again and accepts in slots 490 to 529")
    return case


def stop_block(case, fc, comment):
    """Six drain slots after a restart request and the block of the stop, sampled with fc."""
    for number in range(1, 7):
        case.idle_slot(comment=f"drain {number}")
    return case.idle_slot(fc=fc, comment=f"stop, {comment}")


@test
def restart_stop():
    from . import gen
    from . import monitor as mon
    from .gen_monitor import TEST_PULSE, spy_control

    full = geo.CURRENT is geo.FULL
    case = ReadoutCase("restart_stop", 125, Ready("always", 0, 0))
    rng = case.rng
    settings = gen.menu_settings(rng)
    latency, window = (8, 2) if full else (4, 1)
    settings[regs.READOUT] = readout_value(latency, window)
    select = 0x5555_5555 & ((1 << min(geo.LINKS, 32)) - 1)
    accepts = []

    def inject_setup():
        words = geo.pack_links(traffic.noise(rng, traffic.empty(), 0.3, top=6))
        for word in range(8):
            for link in range(geo.LINKS):
                case.stim.write(mon.pattern(word, link), int(words[link, word]))
        case.stim.write(mon.inject_select(0), select)
        case.stim.write(mon.INJECT_CTRL, mon.INJECT_ENABLE)

    def run(count, fc_at, restart=True, size=window):
        """A crossing-zero and count crossings, the last with a restart request."""
        case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
        for number in range(count):
            fc = (1 if number == 0 else 0) | fc_at.get(number, 0)
            slot = traffic_slot(case, rng, fc=fc, comment="crossing-zero" if number == 0 else "")
            if fc & ACCEPT:
                accepts.append(size)
        if restart:
            case.apb_write(slot, 2, regs.CTRL, regs.CTRL_RESTART, err=0)
        return slot

    def waiting(reads):
        case.idle_slot(comment="waiting")
        case.stim.idle(6)
        for address in reads:
            case.stim.read(address)

    def spy_readback():
        for address in (mon.SPY_CTRL, mon.SPY_STATUS):
            case.stim.read(address)
        for index in range(mon.SPY_WORDS):
            case.stim.read(mon.SPY_DATA + 4 * index)

    case.start(settings)
    inject_setup()

    # an accept in the stop cycle takes no event number
    run(12, {3: ACCEPT, 8: ACCEPT})
    slot = stop_block(case, ACCEPT, "accept")
    case.apb_read(slot, 2, regs.STATUS, regs.STATUS_WAITING, 0)
    case.apb_read(slot, 6, RO_ACCEPT_COUNT, 2, 0)
    waiting((RO_ACCEPT_COUNT, RO_WINDOW_ERROR_COUNT, regs.CZ_IGNORED_COUNT))

    # a test pulse in the stop cycle injects nothing and does not trigger the armed spy
    case.stim.write(mon.SPY_CTRL, spy_control(1, 0))
    run(14, {0: ACCEPT, 4: ACCEPT, 9: ACCEPT})
    slot = stop_block(case, TEST_PULSE, "test pulse")
    case.apb_read(slot, 2, regs.STATUS, regs.STATUS_WAITING, 0)
    waiting((mon.SPY_STATUS, mon.SPY_CTRL, RO_ACCEPT_COUNT))
    run(30, {0: ACCEPT, 3: ACCEPT | TEST_PULSE, 6: ACCEPT, 12: TEST_PULSE, 20: ACCEPT})
    stop_block(case, 0, "plain")
    waiting((RO_ACCEPT_COUNT,))
    spy_readback()

    # a crossing-zero, an accept and a test pulse in the stop cycle
    case.stim.write(mon.SPY_CTRL, spy_control(1, 1, 3))
    run(16, {5: ACCEPT, 10: ACCEPT})
    slot = stop_block(case, 1 | ACCEPT | TEST_PULSE, "crossing-zero, accept and test pulse")
    case.apb_read(slot, 2, regs.STATUS, regs.STATUS_WAITING, 0)
    case.apb_read(slot, 6, regs.CZ_IGNORED_COUNT, 1, 0)
    waiting((mon.SPY_STATUS, RO_ACCEPT_COUNT, regs.CZ_IGNORED_COUNT))
    run(30, {0: ACCEPT, 1: TEST_PULSE, 5: ACCEPT, 9: ACCEPT | TEST_PULSE, 25: ACCEPT})
    stop_block(case, 0, "plain")
    waiting((RO_ACCEPT_COUNT,))
    spy_readback()

    # a resync in the stop cycle would be deferred after a commit made in the drain: it
    # neither counts nor defers, and the request still pending is committed after the stop
    run(14, {2: ACCEPT, 9: ACCEPT})
    slot = case.idle_slot(comment="drain 1, READOUT written and a commit requested")
    case.commit_window(slot, latency, 1)
    case.idle_slot(fc=2, comment="drain 2, resync commits")
    slot = case.idle_slot(comment="drain 3, commit requested")
    case.apb_write(slot, 4, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
    for number in range(4, 7):
        case.idle_slot(comment=f"drain {number}")
    slot = case.idle_slot(fc=2, comment="stop, resync with a commit pending")
    case.apb_read(slot, 4, regs.STATUS)
    waiting((regs.STATUS, regs.DEFER_COUNT, regs.CZ_IGNORED_COUNT))
    run(20, {0: ACCEPT, 4: ACCEPT, 11: ACCEPT}, size=1)
    stop_block(case, 0, "plain")
    waiting((regs.STATUS, regs.DEFER_COUNT))
    case.stim.idle(case.drain_cycles(accepts[-6:], "always"))

    # after a reset, every fast command in the stop cycle with a commit requested in the
    # drain, which the resync would make at once
    case.stim.reset(8)
    case.configure(settings)
    inject_setup()
    case.stim.write(mon.SPY_CTRL, spy_control(1, 0))
    run(12, {4: ACCEPT, 9: ACCEPT})
    slot = case.idle_slot(comment="drain 1, commit requested")
    case.apb_write(slot, 4, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
    for number in range(2, 7):
        case.idle_slot(comment=f"drain {number}")
    slot = case.idle_slot(fc=0xF, comment="stop, every fast command")
    case.apb_read(slot, 4, regs.STATUS)
    waiting((regs.STATUS, regs.DEFER_COUNT, regs.CZ_IGNORED_COUNT, RO_ACCEPT_COUNT,
             mon.SPY_STATUS))
    slot = run(30, {0: ACCEPT, 2: TEST_PULSE, 5: ACCEPT, 9: ACCEPT | TEST_PULSE, 24: ACCEPT},
               restart=False)
    case.apb_read(slot, 2, regs.STATUS)
    case.notes.append("restarts with an accept, a test pulse, a crossing-zero with both, a "
                      "resync that a commit in the drain would defer, and after a reset every "
                      "fast command with a commit requested, each sampled in the stop cycle, "
                      "then a crossing-zero and traffic with accepts and test pulses, injection "
                      "on test pulses and the spy armed for one")
    slot = traffic_slot(case, rng, comment="last crossing, restart")
    case.apb_write(slot, 2, regs.CTRL, regs.CTRL_RESTART, err=0)
    stop_block(case, 0, "plain")
    case.stim.idle(case.drain_cycles(accepts, "always"))
    for address in READ_BACK + (regs.STATUS, regs.DEFER_COUNT, regs.CZ_IGNORED_COUNT):
        case.stim.read(address)
    spy_readback()

    # a menu change requested in the drain and pending at the stop is copied into both banks
    # in the next cycle, and shadow writes that complete up to then are refused
    shadow = dict(settings)
    changed = [readout_value(11, 3), readout_value(8, 2)] if full else \
        [readout_value(5, 1), readout_value(4, 1)]
    threshold = regs.class_cfg(1)
    checks = []
    run(16, {4: ACCEPT, 9: ACCEPT})
    # class 1 at threshold 0 takes every tower that passes the ratio cut, so that the new
    # bank shows in many frames of the reduced build as well
    shadow[threshold] &= ~0xFFF
    shadow[regs.READOUT] = changed[0]
    slot = case.idle_slot(comment="drain 1, class 1 threshold and READOUT written, commit "
                          "requested")
    case.apb_write(slot, 1, threshold, shadow[threshold], err=0)
    case.apb_write(slot, 3, regs.READOUT, shadow[regs.READOUT], err=0)
    case.apb_write(slot, 5, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
    slot = case.idle_slot(comment="drain 2, shadow write refused")
    case.apb_write(slot, 2, regs.JET_SEED, 55, err=1)
    case.apb_read(slot, 5, regs.STATUS)
    for number in range(3, 6):
        case.idle_slot(comment=f"drain {number}")
    slot = case.idle_slot(comment="drain 6, shadow write completing in the stop cycle")
    case.apb_write(slot, 8, regs.JET_SEED, 55, err=1)
    slot = case.idle_slot(comment="stop with a commit pending, shadow write after the copy")
    case.apb_write(slot, 0, regs.JET_SEED, 55, err=0)
    shadow[regs.JET_SEED] = 55
    for phase, address in ((3, regs.CTRL), (5, regs.STATUS), (7, regs.COMMIT_COUNT)):
        case.apb_read(slot, phase, address)
    waiting((regs.CTRL, regs.STATUS, regs.COMMIT_COUNT, regs.REFUSED_COUNT, regs.IRQ_STATUS,
             threshold, regs.READOUT, regs.JET_SEED))
    case.stim.write(regs.IRQ_STATUS, regs.IRQ_COMMIT_DONE)
    case.stim.read(regs.IRQ_STATUS)

    # the next run shows the new menu, and JET_SEED follows by a resync in it
    first = len(case.stim.blocks())
    window = shadow[regs.READOUT] >> 16 or 1
    slot = run(24, {3: ACCEPT, 6: 2, 8: ACCEPT, 14: ACCEPT, 19: ACCEPT}, restart=False,
               size=window)
    checks.append((first, len(case.stim.blocks()), threshold, settings[threshold]))
    blocks = case.stim.blocks()
    case.apb_write(blocks[first + 5], 3, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
    case.apb_read(blocks[first + 10], 2, regs.STATUS)
    case.apb_write(slot, 2, regs.CTRL, regs.CTRL_RESTART, err=0)
    stop_block(case, 0, "plain")
    waiting((regs.STATUS, regs.COMMIT_COUNT, regs.DEFER_COUNT))

    # a commit deferred at the stop is made in both banks after it and the deferral ends,
    # once when due in the stop slot and once when due two slots after it
    for index, drain in enumerate((1, 3)):
        old = shadow[threshold]
        shadow[regs.READOUT] = changed[1 - index]
        slot = run(14, {2: ACCEPT, 8: ACCEPT}, restart=False, size=window)
        case.apb_write(slot, 2, regs.CTRL, regs.CTRL_RESTART, err=0)
        if drain > 1:
            for number in range(1, drain - 1):
                case.idle_slot(comment=f"drain {number}")
            slot = case.idle_slot(comment=f"drain {drain - 1}, READOUT written and a commit "
                                  "requested")
            case.apb_write(slot, 1, regs.READOUT, shadow[regs.READOUT], err=0)
            case.apb_write(slot, 3, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
        else:
            case.apb_write(slot, 4, regs.READOUT, shadow[regs.READOUT], err=0)
            case.apb_write(slot, 6, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
        shadow[threshold] = settings[threshold] & ~(0xFFF * index)
        slot = case.idle_slot(fc=2, comment=f"drain {drain}, resync commits, class 1 "
                              "threshold written and a commit requested")
        case.apb_write(slot, 3, threshold, shadow[threshold], err=0)
        case.apb_write(slot, 5, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
        slot = case.idle_slot(fc=2, comment=f"drain {drain + 1}, resync deferred")
        case.apb_read(slot, 5, regs.STATUS)
        slot = case.idle_slot(fc=2, comment=f"drain {drain + 2}, resync while deferred")
        case.apb_read(slot, 4, regs.DEFER_COUNT)
        case.apb_read(slot, 6, regs.STATUS)
        for number in range(drain + 3, 7):
            case.idle_slot(comment=f"drain {number}")
        if index:
            slot = case.idle_slot(comment="stop with a commit deferred, CTRL read in the copy "
                                  "cycle, shadow write taken")
            case.apb_read(slot, 0, regs.CTRL)
            case.apb_write(slot, 1, regs.JET_SEED, 60, err=0)
            shadow[regs.JET_SEED] = 60
        else:
            slot = case.idle_slot(comment="stop with a commit deferred, shadow write refused")
            case.apb_write(slot, 0, regs.JET_SEED, 60, err=1)
        for phase, address in ((3, regs.CTRL), (5, regs.STATUS), (7, regs.COMMIT_COUNT)):
            case.apb_read(slot, phase, address)
        waiting((regs.CTRL, regs.STATUS, regs.COMMIT_COUNT, regs.DEFER_COUNT,
                 regs.REFUSED_COUNT, regs.IRQ_STATUS, threshold))
        case.stim.write(regs.IRQ_STATUS, regs.IRQ_COMMIT_DONE)
        case.stim.read(regs.IRQ_STATUS)
        if index:
            # a commit requested while waiting is made at once
            shadow[regs.SUM_THRESHOLD] = settings[regs.SUM_THRESHOLD] + 2
            case.stim.write(regs.SUM_THRESHOLD, shadow[regs.SUM_THRESHOLD])
            case.stim.write(regs.CTRL, regs.CTRL_COMMIT_REQUEST)
            case.stim.idle(2)
            for address in (regs.CTRL, regs.STATUS, regs.COMMIT_COUNT, regs.SUM_THRESHOLD):
                case.stim.read(address)
        window = shadow[regs.READOUT] >> 16 or 1
        first = len(case.stim.blocks())
        run(20, {3: ACCEPT, 9: ACCEPT, 15: ACCEPT}, size=window)
        checks.append((first, len(case.stim.blocks()), threshold, old))
        stop_block(case, 0, "plain")
        waiting((regs.STATUS, regs.COMMIT_COUNT))

    # a commit request that completes in the stop cycle is made in the same way
    old = shadow[threshold]
    shadow[threshold] = settings[threshold]
    slot = run(12, {2: ACCEPT, 7: ACCEPT}, size=window)
    for number in range(1, 7):
        slot = case.idle_slot(comment=f"drain {number}")
        if number == 3:
            case.apb_write(slot, 2, threshold, shadow[threshold], err=0)
    case.apb_write(slot, 8, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
    slot = case.idle_slot(comment="stop, commit requested in this cycle")
    for phase, address in ((0, regs.CTRL), (3, regs.CTRL), (5, regs.STATUS),
                           (7, regs.COMMIT_COUNT)):
        case.apb_read(slot, phase, address)
    waiting((regs.IRQ_STATUS, threshold))
    first = len(case.stim.blocks())
    run(20, {3: ACCEPT, 9: ACCEPT, 15: ACCEPT}, size=window)
    checks.append((first, len(case.stim.blocks()), threshold, old))
    stop_block(case, 0, "plain")
    case.stim.idle(case.drain_cycles(accepts, "always"))
    for address in READ_BACK + (regs.STATUS, regs.COMMIT_COUNT, regs.DEFER_COUNT,
                                regs.REFUSED_COUNT):
        case.stim.read(address)
    case.stim.end(24)
    case.notes.append("then a class 1 threshold and READOUT requested in the drain and pending "
                      "at the stop, shadow writes refused before the copy and taken after it, "
                      "twice a commit deferred at the stop, due in the stop slot and two slots "
                      "after it, and a commit request completing in the stop cycle")
    case.run()
    for first, last, address, value in checks:
        changed_frames = menu_shows(case.model, first, last, address, value)
        if not changed_frames:
            raise ModelError(f"{case.name}: no frame of blocks {first} to {last - 1} depends "
                             f"on the {regs.name(address)} committed at the stop")
        case.notes.append(f"blocks {first} to {last - 1}: {changed_frames} frames differ from "
                          "those under the threshold before the stop")
    return case


def menu_shows(model, first, last, address, value):
    """Frames of blocks first to last - 1 that would differ with one shadow value put back."""
    from . import physics
    count = 0
    for crossing in model.crossings:
        if not first <= crossing.block < last:
            continue
        shadow = dict(crossing.settings.shadow)
        shadow[address] = value
        before = physics.process(crossing.raw, crossing.status, regs.Settings.from_shadow(shadow))
        words = physics.frame_words(before, crossing.bcid, crossing.epoch,
                                    int(crossing.settings.selfcheck))
        count += list(words) != list(crossing.words)
    return count


@test
def readout_restart():
    from . import gen

    case = ReadoutCase("readout_restart", 126, Ready("always", 0, 0))
    rng = case.rng
    settings = gen.menu_settings(rng)
    settings[regs.READOUT] = readout_value(40, 3)
    case.start(settings)
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    plan = Plan(case, rng)

    # slots 0 to 69 carry crossings, 70 to 75 drain and the next crossing-zero starts slot 76
    restart, start = 69, 76
    plan.crossing(fc=1, comment="crossing-zero")
    plan.run_to(restart, accept_every=7, first=44)
    slot = plan.crossing(comment="restart")
    case.apb_write(slot, 2, regs.CTRL, regs.CTRL_RESTART, err=0)
    for number in range(1, 7):
        case.idle_slot(comment=f"drain {number}")
    case.idle_slot(comment="stop")
    waiting_blocks(case, 2)
    plan.count = start
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)

    # windows by accept slot: L 40 W 3 up to slot 113, L 47 W 1 from 114, L 57 W 2 from 125
    phases = [
        ((40, 3), [76, 80, 84, 88, 92, 96, 100, 104, 107, 111], None),
        ((47, 1), [116, 119, 122], (47, 1)),
        ((57, 2), [126, 129, 132, 135, 140, 144], (57, 2)),
    ]
    for (latency, window), slots, change in phases:
        if change:
            plan.commit(*change)
        for count in slots:
            plan.run_to(count)
            fc = ACCEPT | (1 if count == start else 0)
            x = count - latency
            reach = [x + offset for offset in range(window)]
            where = ("before the restart" if max(reach) <= restart
                     else "into the drain" if min(reach) <= start - 1
                     else "after the restart")
            plan.crossing(fc=fc, comment=f"accept L {latency} W {window}, slots {reach[0]} to "
                          f"{reach[-1]}, {where}")
    plan.run_to(150)
    case.notes.append(f"a restart requested in slot {restart} and a crossing-zero in slot {start}, "
                      "accepts from that crossing-zero on with windows before the restart, "
                      "across its last crossing and into the six drain slots, at L 40 W 3, "
                      "L 47 W 1 and L 57 W 2")
    case.close(gen.moderate(rng), accepts=plan.accepts)
    return case


@test
def readout_lost_restart_window():
    case = lossy_case("readout_lost_restart_window", 127, readout_value(480, 3))

    # a burst at L 480 and W 3 from the crossing-zero after a restart, with the derandomizer
    # empty at its start: its windows read crossings from before the restart, and the
    # crossings after it write their rows while the copy falls behind
    restart, start, after = 560, 567, 60
    spaced = range(490, restart, 10)
    light = range(start - 480, start + after - 477)
    accepts = []
    for count in range(restart + 1):
        fc = (1 if count == 0 else 0) | (ACCEPT if count in spaced else 0)
        slot = lossy_slot(case, fc, count in light)
        if count in spaced:
            accepts.append(3)
    case.apb_write(slot, 2, regs.CTRL, regs.CTRL_RESTART, err=0)
    for count in range(restart + 1, start):
        case.idle_slot(comment="drain")
    waiting_blocks(case, 2)
    for count in range(after + 40):
        fc = (1 if count == 0 else 0) | (ACCEPT if count < after else 0)
        lossy_slot(case, fc, False)
        if count < after:
            accepts.append(3)
    lossy_close(case, accepts, ())
    case.notes.append(f"accepts every 10 slots from slot {spaced[0]} at L 480 and W 3, a restart "
                      f"requested in slot {restart}, two waiting blocks, then {after + 40} "
                      f"crossings from a crossing-zero in slot {start} with accepts in the first "
                      f"{after}")
    return case
