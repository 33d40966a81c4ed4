from dataclasses import dataclass

import numpy as np

from . import geometry as geo
from . import monitor
from . import physics
from . import regs
from .crc import crc16_rows
from .stim import DONT_CARE, Apb, Comment, End, Idle, Reset, Slot, StimulusError

WAITING, RUNNING, DRAINING = "waiting", "running", "draining"
RESTART_DRAIN_SLOTS = 6
COMMIT_SPACING = 6
COUNTER_MAX = 0xFFFF_FFFF

# cycles after an event during which a read of the affected register is not pinned down
SETTLE = 2
COUNT_SETTLE = 3

# windows of IRQ_STATUS causes, which the monitor takes bit by bit instead
IRQ_CAUSES = ("IRQ_STATUS is set", "IRQ_STATUS follows an accept")

# RO_OCCUPANCY and RO_THROTTLE_COUNT follow the stream, so their reads must be blocking
OPEN_READOUT = (0x8004, 0x8014)


class ModelError(Exception):
    """A value that a test case asserted differs from what the model computes."""


@dataclass
class Crossing:
    block: int
    cycle: int
    slot_index: int
    bcid: int
    cz: bool
    epoch: int
    settings: regs.Settings
    segment: int
    status: np.ndarray = None
    raw: np.ndarray = None
    physics: "physics.Physics" = None
    words: list = None
    skew: np.ndarray = None
    own_status: np.ndarray = None
    injected: np.ndarray = None


@dataclass
class SlotRecord:
    cycle: int
    count: int
    crossing: bool
    bcid: int
    cz: bool
    epoch: int
    settings: regs.Settings
    segment: int


class Timeline:
    """The stimulus laid out on absolute model cycles, as the testbench drives it."""

    def __init__(self, stimulus):
        self.block_start = []
        self.fast = {}
        self.resets = []
        self.accesses = []
        self.loose = {}
        frames = []
        gaps = []
        junk = []
        cycle = 0
        bfm_free = 0
        # the monitoring range has free wait states, so nothing may queue behind its accesses
        unsure = False
        held = None
        for item in stimulus.items:
            if held is not None and not isinstance(item, (Reset, Comment)):
                raise StimulusError("a held access is not followed by a reset")
            if isinstance(item, Apb) and item.held:
                held = self.hold(item, cycle, bfm_free)
                cycle = held.setup + 1
                bfm_free = cycle
            elif isinstance(item, Slot):
                start = cycle
                self.block_start.append(start)
                if item.fc:
                    self.fast[start] = item.fc & 0xF
                for phase, value in item.fcat:
                    if not 1 <= phase < geo.PHASES:
                        raise StimulusError(f"block {len(self.block_start) - 1}: "
                                            f"fcat phase {phase}")
                    self.fast[start + phase] = value & 0xF
                for frame in item.frames:
                    if not 0 <= frame.start <= 17 or not 0 <= frame.link < geo.LINKS:
                        raise StimulusError(f"block {len(self.block_start) - 1}: bad frame "
                                            f"on link {frame.link} at {frame.start}")
                    frames.append((start + frame.start, frame.link, frame.bcid & 0xFFF,
                                   frame.status & 0xF, frame.crcxor & 0xFFFF, *frame.words))
                    gaps.extend((start + frame.start + gap, frame.link) for gap in frame.gaps)
                for link, phase, sof, word in item.junk:
                    junk.append((start + phase, link, sof, word))
                for access in item.apb:
                    readout = regs.region_of(access.addr) == "readout"
                    if readout and access.write and access.waits is None:
                        raise StimulusError("in-block writes to the readout range are modelled "
                                            "only with pinned wait states")
                    if unsure and start + access.phase < bfm_free:
                        raise StimulusError(f"block {len(self.block_start) - 1}: an access "
                                            "queues behind a monitoring or readout access")
                    access.setup = max(start + access.phase, bfm_free)
                    bfm_free = monitor.place(access)
                    if readout:
                        # one to seven wait states, and the read must hold over all of them
                        access.access = access.setup + 2
                        access.latest = access.setup + 1 + monitor.MAX_WAITS
                        bfm_free = access.latest + 1
                        if access.waits is not None:
                            monitor.pin(access)
                    unsure = access.latest > access.access or access.waits is not None
                    self.accesses.append(access)
                cycle += geo.PHASES
            elif isinstance(item, Apb):
                access = item
                access.setup = max(cycle, bfm_free)
                monitor.place(access)
                unsure = False
                self.loose[access.setup] = "a blocking access"
                cycle = access.access + 1
                bfm_free = cycle
                self.accesses.append(access)
            elif isinstance(item, Reset):
                if bfm_free > cycle:
                    raise StimulusError(f"reset at cycle {cycle} while an APB access runs")
                self.resets.append((cycle, cycle + item.cycles))
                cycle += item.cycles
                if held is not None:
                    bfm_free = self.release(held, cycle)
                    held = None
            elif isinstance(item, (Idle, End)):
                self.loose[cycle] = f"'{type(item).__name__.lower()}'"
                cycle += item.cycles
            elif not isinstance(item, Comment):
                raise StimulusError(f"unknown stimulus item {item!r}")
        self.cycles = cycle

        size = cycle + 2 * geo.PHASES + 1
        self.valid = np.zeros((size, geo.LINKS), dtype=bool)
        self.sof = np.zeros((size, geo.LINKS), dtype=bool)
        self.data = np.zeros((size, geo.LINKS), dtype=np.uint32)
        in_reset = np.zeros(size, dtype=bool)
        for first, last in self.resets:
            in_reset[first:last] = True

        # frames, nine words each, with the header built from the payload
        table = np.array(frames, dtype=np.int64).reshape(-1, 13)
        words = table[:, 5:].astype(np.uint32)
        header = (table[:, 2] << 20 | table[:, 3] << 16 | (crc16_rows(words) ^ table[:, 4]))
        cycles = table[:, :1] + np.arange(geo.PHASES)[None, :]
        links = np.repeat(table[:, 1:2], geo.PHASES, axis=1)
        junk_table = np.array(junk, dtype=np.int64).reshape(-1, 4)
        every_cycle = np.concatenate([cycles.ravel(), junk_table[:, 0]])
        every_link = np.concatenate([links.ravel(), junk_table[:, 1]])
        keys, counts = np.unique(every_cycle * geo.LINKS + every_link, return_counts=True)
        if (counts > 1).any():
            key = int(keys[np.argmax(counts > 1)])
            raise StimulusError(f"two words on link {key % geo.LINKS} at cycle "
                                f"{key // geo.LINKS}")
        if in_reset[every_cycle].any():
            first = int(np.argmax(in_reset[every_cycle]))
            raise StimulusError(f"link {int(every_link[first])} is driven at cycle "
                                f"{int(every_cycle[first])}, inside a reset")
        self.valid[cycles, links] = True
        self.sof[cycles[:, 0], links[:, 0]] = True
        self.data[cycles[:, 0], links[:, 0]] = header.astype(np.uint32)
        self.data[cycles[:, 1:], links[:, 1:]] = words
        for at, link in gaps:
            self.valid[at, link] = False
            self.sof[at, link] = False
            self.data[at, link] = 0
        for at, link, sof, word in junk:
            self.valid[at, link] = True
            self.sof[at, link] = bool(sof)
            self.data[at, link] = word
        self.rst = in_reset
        self.block_of = {start: block for block, start in enumerate(self.block_start)}

    def hold(self, access, cycle, bfm_free):
        """A held access: it waits for the bus, and its setup phase comes in the cycle before
        the reset."""
        access.setup = max(cycle, bfm_free)
        self.loose[cycle] = "a held access"
        self.accesses.append(access)
        return access

    @staticmethod
    def release(access, cycle):
        """The held access completes as one whose setup phase is the first cycle after the
        reset, which is cycle."""
        access.setup = cycle
        return monitor.place(access)


class Control:
    """Slot timing, fast commands, registers and commits, one port cycle at a time."""

    def __init__(self, timeline):
        self.timeline = timeline
        self.slots = []
        self.windows = []
        self.checks = []
        self.irq_reads = []
        self.irq_clears = []
        self.irq_causes = []
        self.mon_accesses = []
        self.watch = set()
        self.snapshots = {}
        self.segment = -1
        self.readout = None
        self.reset_state()

    def reset_state(self):
        self.state = WAITING
        self.started = False
        self.origin = 0
        self.count = 0
        self.bcid = 0
        self.drain_left = 0
        self.restart_request = False
        self.shadow = regs.shadow_reset()
        settings = regs.Settings.from_shadow(self.shadow)
        self.banks = [settings, settings]
        self.epoch = 0
        self.commit_request = False
        self.copy_at = None
        self.copied = None
        self.flipped = False
        self.last_commit = None
        self.deferred = None
        self.counter = {address: 0 for address in regs.COUNTERS}
        self.irq_status = 0
        self.irq_enable = 0
        self.scratch = 0

    def unsettle(self, address, first, last, reason):
        self.windows.append((address, first, last, reason))

    def bump(self, address, cycle, settle=COUNT_SETTLE):
        self.counter[address] = min(self.counter[address] + 1, COUNTER_MAX)
        self.unsettle(address, cycle, cycle + settle, f"{regs.name(address)} increments")

    def raise_irq(self, bits, cycle, first=0, last=COUNT_SETTLE - 1, settle=COUNT_SETTLE,
                  reason="IRQ_STATUS is set"):
        # the cause is set in one cycle of cycle + first to cycle + last, and the monitor
        # works out every read and irq check from it, clearing writes that meet it included
        self.irq_status |= bits
        self.irq_causes.append((bits, cycle + first, cycle + last))
        self.unsettle(regs.IRQ_STATUS, cycle, cycle + settle, reason)

    def run(self):
        timeline = self.timeline
        access_at = {access.access: access for access in timeline.accesses}
        for cycle in range(timeline.cycles):
            if timeline.rst[cycle]:
                if cycle in access_at:
                    raise StimulusError(f"APB access completes at cycle {cycle} inside a reset")
                self.reset_state()
                continue
            if cycle in self.watch:
                self.snapshots[cycle] = (self.irq_status, self.irq_enable)
            pending = []
            access = access_at.get(cycle)
            if access is not None:
                self.apb(cycle, access, pending)
            if self.copy_at is not None and self.copy_at[0] == cycle:
                self.copy(cycle)
            self.fast_command(cycle, timeline.fast.get(cycle, 0))
            for effect in pending:
                effect()
            if cycle in timeline.loose and self.state != WAITING:
                raise StimulusError(f"cycle {cycle}: {timeline.loose[cycle]} while the slot "
                                    "runs, where only slot blocks keep the block timing exact")
        if self.state != WAITING:
            raise StimulusError("the slot still runs at the end of the test; stop it with "
                                "CTRL.RESTART so that no crossing lacks its slot block")
        return self.slots

    # slot timing and fast commands

    def fast_command(self, cycle, value):
        if self.state == WAITING:
            # a request made while waiting is copied before this, and one written in this cycle
            # is set after it, so a resync here finds no request
            if value & 1:
                self.start(cycle)
                self.accept(cycle, value)
            return

        phase = (cycle - self.origin) % geo.PHASES
        if phase:
            if value & 1:
                self.ignore_cz(cycle)
            return

        # the other fast commands in the cycle the slot stops are ignored as while it waits
        if self.state == DRAINING:
            self.drain_left -= 1
            if self.drain_left == 0:
                self.stop(cycle)
                if value & 1:
                    self.ignore_cz(cycle)
                return
        if self.state == RUNNING and self.restart_request:
            self.state = DRAINING
            self.drain_left = RESTART_DRAIN_SLOTS
            self.restart_request = False
            self.unsettle(regs.STATUS, cycle, cycle + SETTLE, "draining starts")

        self.count += 1
        if self.state == RUNNING:
            cz = bool(value & 1)
            self.bcid = 0 if cz else (self.bcid + 1) % 4096
        else:
            cz = False
            self.bcid = (self.bcid + 1) % 4096
            if value & 1:
                self.ignore_cz(cycle)
        for address in (regs.BCID, regs.SLOT_INDEX):
            self.unsettle(address, cycle, cycle + SETTLE, "new slot")

        if self.deferred is not None and self.deferred == self.count:
            self.commit(cycle)
        elif value & 2:
            self.resync(cycle)
        self.record(cycle, self.state == RUNNING, cz)
        self.accept(cycle, value)

    def accept(self, cycle, value):
        if value & 4 and self.readout is not None:
            self.readout.accept(cycle, self.slots[-1])

    def record(self, cycle, crossing, cz):
        self.slots.append(SlotRecord(cycle, self.count, crossing, self.bcid, cz, self.epoch,
                                     self.banks[self.epoch], self.segment))

    def start(self, cycle):
        if self.started:
            self.count += 1
        else:
            self.count = 0
        self.started = True
        self.state = RUNNING
        self.origin = cycle
        self.bcid = 0
        self.last_commit = None
        self.segment += 1
        for address in (regs.STATUS, regs.BCID, regs.SLOT_INDEX):
            self.unsettle(address, cycle, cycle + SETTLE, "slot starts")
        self.record(cycle, True, True)

    def stop(self, cycle):
        self.state = WAITING
        self.unsettle(regs.STATUS, cycle, cycle + SETTLE, "slot stops")

        # a commit requested or deferred at the stop is copied into both banks
        if self.commit_request:
            self.deferred = None
            self.copy_at = (cycle + 1, "both")

    def ignore_cz(self, cycle):
        self.bump(regs.CZ_IGNORED_COUNT, cycle)
        self.raise_irq(regs.IRQ_CZ_IGNORED, cycle)

    # configuration commit

    def resync(self, cycle):
        if not self.commit_request or self.deferred is not None:
            return
        if self.last_commit is None or self.count >= self.last_commit + COMMIT_SPACING:
            self.commit(cycle)
        else:
            self.deferred = self.last_commit + COMMIT_SPACING
            self.bump(regs.DEFER_COUNT, cycle)
            self.unsettle(regs.STATUS, cycle, cycle + COUNT_SETTLE, "commit deferred")

    def commit(self, cycle):
        self.copy_at = (cycle + 1, "flip")
        self.last_commit = self.count
        self.deferred = None
        self.unsettle(regs.STATUS, cycle + 1, cycle + geo.PHASES + SETTLE, "epoch flips")

    def copy(self, cycle):
        settings = regs.Settings.from_shadow(self.shadow)
        self.flipped = self.copy_at[1] == "flip"
        if self.flipped:
            self.banks[1 - self.epoch] = settings
            self.epoch ^= 1
        else:
            self.banks = [settings, settings]
        self.copy_at = None
        self.copied = cycle
        self.commit_request = False
        self.bump(regs.COMMIT_COUNT, cycle)
        self.raise_irq(regs.IRQ_COMMIT_DONE, cycle)
        self.unsettle(regs.STATUS, cycle, cycle + SETTLE, "commit")

    # registers

    def status_value(self):
        value = 0
        if self.state in (RUNNING, DRAINING):
            value |= regs.STATUS_RUNNING
        if self.state == DRAINING:
            value |= regs.STATUS_DRAINING
        if self.state == WAITING:
            value |= regs.STATUS_WAITING
        if self.commit_request:
            value |= regs.STATUS_COMMIT_PENDING
        if self.deferred is not None:
            value |= regs.STATUS_COMMIT_DEFERRED
        if self.epoch:
            value |= regs.STATUS_EPOCH
        return value

    def read_value(self, cycle, address):
        area = regs.region_of(address)
        if area == "unmapped":
            return 0, 1
        if area == "shadow":
            return self.shadow[address], 0
        if area == "readout" and self.readout is not None:
            return self.readout.read(cycle, address)
        if area != "control":
            raise StimulusError(f"read of {address:04x} is not modelled")
        value = {
            regs.ID: regs.CHIP_ID,
            regs.CTRL: int(self.commit_request),
            regs.STATUS: self.status_value(),
            regs.IRQ_STATUS: self.irq_status,
            regs.IRQ_ENABLE: self.irq_enable,
            regs.BCID: self.bcid,
            regs.SLOT_INDEX: self.count & 0xFFFF,
            regs.SCRATCH: self.scratch,
        }.get(address)
        if value is None:
            value = self.counter[address]
        return value, 0

    def apb(self, cycle, access, pending):
        address = access.addr & 0xFFFC
        if regs.region_of(address) == "mon":
            self.mon_accesses.append(access)
            return
        self.checks.append((cycle, address, access))
        if access.latest > access.access and address in OPEN_READOUT:
            raise StimulusError(f"cycle {cycle}: an in-block read of {regs.name(address)} is "
                                "not modelled")
        if not access.write:
            data, err = self.read_value(cycle, address)
            if address == regs.IRQ_STATUS:
                self.irq_reads.append((cycle, access, data))
                data = None
            expect(access, data, err)
            return
        err = self.write(cycle, address, access.data, access.strb, pending)
        expect(access, None, err)

    def write(self, cycle, address, data, strobe, pending):
        area = regs.region_of(address)
        if area == "unmapped":
            return 1
        if area == "readout" and self.readout is not None:
            return self.readout.write(cycle, address, data, strobe, pending)
        if area in ("mon", "readout"):
            raise StimulusError(f"write to {address:04x} is not modelled")
        if area == "shadow":
            if self.commit_request:
                self.bump(regs.REFUSED_COUNT, cycle, SETTLE)
                return 1
            mask = regs.SHADOW[address][0]
            value = regs.merge(self.shadow[address], data, strobe, mask)
            pending.append(lambda: self.shadow.__setitem__(address, value))
            return 0
        if address in regs.READ_ONLY:
            return 1
        if address in regs.COUNTERS:
            pending.append(lambda: self.counter.__setitem__(address, 0))
            return 0
        low = data & 0xFF if strobe & 1 else 0
        if address == regs.CTRL:
            if low & regs.CTRL_COMMIT_REQUEST:
                pending.append(lambda: self.request_commit(cycle))
            if low & regs.CTRL_RESTART and self.state == RUNNING:
                # a write completing at phase 0 drains that slot already
                if (cycle - self.origin) % geo.PHASES == 0:
                    self.restart_request = True
                else:
                    pending.append(lambda: setattr(self, "restart_request", True))
            return 0
        if address == regs.IRQ_STATUS:
            self.irq_clears.append((cycle, low))
            pending.append(lambda: setattr(self, "irq_status", self.irq_status & ~low))
            return 0
        if address == regs.IRQ_ENABLE:
            value = regs.merge(self.irq_enable, data, strobe, 0xFF)
            pending.append(lambda: setattr(self, "irq_enable", value))
            return 0
        if address == regs.SCRATCH:
            value = regs.merge(self.scratch, data, strobe, 0xFFFF_FFFF)
            pending.append(lambda: setattr(self, "scratch", value))
            return 0
        raise AssertionError(f"unhandled control register {address:04x}")

    def request_commit(self, cycle):
        if self.commit_request:
            return

        # a request completing in the copy cycle of a commit is taken by that commit, the same
        # boundary as the refusal of shadow writes of a running commit
        if self.copied == cycle:
            return
        self.commit_request = True
        if self.state == WAITING:
            self.copy_at = (cycle + 1, "both")

    def check_windows(self, extra=()):
        windows = {}
        for address, first, last, reason in list(self.windows) + list(extra):
            windows.setdefault(address, []).append((first, last, reason))
        for cycle, address, access in self.checks:
            kind = "write" if access.write else "read"
            if access.write and address not in regs.COUNTERS and address != regs.IRQ_STATUS:
                continue
            for first, last, reason in windows.get(address, ()):
                if address == regs.IRQ_STATUS and reason in IRQ_CAUSES:
                    continue
                if first <= access.latest and cycle < last:
                    raise StimulusError(f"{kind} of {regs.name(address)} at cycle {cycle} falls "
                                        f"in cycles {first}..{last - 1} where it is not pinned "
                                        f"down ({reason})")


def expect(access, data, err):
    """Fill the expectations of an access, or check the ones the test case gave."""
    for name, value in (("data", data), ("err", err)):
        if value is None:
            continue
        given = getattr(access, name)
        if given is None:
            setattr(access, name, value)
        elif given != DONT_CARE and given != value:
            raise ModelError(f"{'write' if access.write else 'read'} of {regs.name(access.addr)} "
                             f"at cycle {access.access}: the case expects {name} {given:x}, "
                             f"the model gives {value:x}")


class Links:
    """Alignment, frame checks and status of the 36 input links, crossing by crossing."""

    def __init__(self, timeline):
        self.timeline = timeline

    def run(self, crossings):
        timeline = self.timeline
        aligned = np.zeros(geo.LINKS, dtype=bool)
        skew = np.zeros(geo.LINKS, dtype=np.int64)
        segment = None
        offsets = np.arange(geo.PHASES)
        for crossing in crossings:
            if crossing.segment != segment:
                aligned[:] = False
                segment = crossing.segment
            status = np.full(geo.LINKS, geo.STATUS_DOWN, dtype=np.int64)
            words = np.zeros((geo.LINKS, 8), dtype=np.uint32)
            masked = crossing.settings.link_mask
            start = crossing.cycle

            # aligned links check the frame at their skew
            links = np.flatnonzero(aligned & ~masked)
            if links.size:
                cycles = start + skew[links][:, None] + offsets[None, :]
                valid = timeline.valid[cycles, links[:, None]]
                sof = timeline.sof[cycles, links[:, None]]
                data = timeline.data[cycles, links[:, None]]
                whole = valid.all(axis=1) & sof[:, 0] & ~sof[:, 1:].any(axis=1)
                crc_ok = crc16_rows(data[:, 1:]) == (data[:, 0] & 0xFFFF)
                bcid_ok = (data[:, 0] >> 20) == crossing.bcid
                status[links] = np.where(~whole, geo.STATUS_DOWN,
                                         np.where(~crc_ok, geo.STATUS_CRC,
                                                  np.where(~bcid_ok, geo.STATUS_BCID,
                                                           geo.STATUS_GOOD)))
                words[links] = data[:, 1:]
                aligned[links[~whole]] = False

            # links that were down try to align at a crossing-zero
            if crossing.cz:
                for link in np.flatnonzero(~aligned & ~masked):
                    if link in links:
                        continue
                    found = self.align(start, link)
                    if found is not None:
                        aligned[link] = True
                        skew[link] = found[0]
                        status[link] = geo.STATUS_GOOD
                        words[link] = found[1]

            status[masked] = geo.STATUS_MASKED
            aligned[masked] = False
            crossing.status = status
            crossing.skew = np.where(np.isin(status, (geo.STATUS_DOWN, geo.STATUS_MASKED)), 0xF,
                                     skew)
            crossing.raw = geo.unpack_links(words, status == geo.STATUS_GOOD)

    def align(self, start, link):
        timeline = self.timeline
        window = np.flatnonzero(timeline.sof[start:start + geo.PHASES, link]
                                & timeline.valid[start:start + geo.PHASES, link])
        if not window.size:
            return None
        header = start + int(window[0])
        cycles = np.arange(header, header + geo.PHASES)
        if not timeline.valid[cycles, link].all() or timeline.sof[cycles[1:], link].any():
            return None
        data = timeline.data[cycles, link]
        if data[0] >> 20 != 0 or int(crc16_rows(data[None, 1:])[0]) != int(data[0]) & 0xFFFF:
            return None
        return int(window[0]), data[1:]


class Model:
    """Runs a stimulus through the chip and produces the expectations of the test case."""

    def __init__(self, stimulus):
        self.stimulus = stimulus
        self.timeline = Timeline(stimulus)
        self.control = Control(self.timeline)
        self.crossings = []
        self._cache = {}

    def run(self):
        timeline = self.timeline
        self.monitor = monitor.Monitor(self)
        slots = self.control.run()
        for slot in slots:
            if not slot.crossing:
                continue
            block = timeline.block_of.get(slot.cycle)
            if block is None:
                raise StimulusError(f"crossing {slot.bcid} at cycle {slot.cycle} does not start "
                                    "a slot block")
            self.crossings.append(Crossing(block, slot.cycle, slot.count & 0xFFFF, slot.bcid,
                                           slot.cz, slot.epoch, slot.settings, slot.segment))
        Links(timeline).run(self.crossings)
        self.monitor.inject()
        for crossing in self.crossings:
            key = (crossing.raw.tobytes(), crossing.status.tobytes(), crossing.settings.ident)
            result = self._cache.get(key)
            if result is None:
                result = physics.process(crossing.raw, crossing.status, crossing.settings)
                self._cache[key] = result
            crossing.physics = result
            crossing.words = physics.frame_words(result, crossing.bcid, crossing.epoch,
                                                 int(crossing.settings.selfcheck))
        self.monitor.run()
        self.fill_irq_reads()
        return self

    def fill_irq_reads(self):
        # the monitoring causes, LINK_ERROR included, are placed in their windows by the
        # monitor, which also takes the clearing writes that meet them
        control = self.control
        control.check_windows()
        for cycle, access, value in control.irq_reads:
            value = self.monitor.irq_status(cycle, value)
            if isinstance(value, monitor.Masked) and access.data not in (None, DONT_CARE):
                if access.data & value.mask != value.data:
                    raise ModelError(f"read of IRQ_STATUS at cycle {cycle}: the case expects "
                                     f"{access.data:x}, the model gives {value:x}")
                continue
            expect(access, value, None)

    def obj_lines(self):
        lines = []
        resets = [first for first, _ in self.timeline.resets]
        for crossing in self.crossings:
            first = crossing.cycle + geo.LATENCY
            last = first + geo.PHASES - 1
            cut = [at for at in resets if at > crossing.cycle]
            if cut and first >= cut[0]:
                continue
            if cut and last >= cut[0]:
                raise StimulusError(f"the output frame of block {crossing.block} is cut by a reset")
            if last >= self.timeline.cycles:
                raise StimulusError(f"the output frame of block {crossing.block} runs past the end")
            words = " ".join(f"{word:08x}" for word in crossing.words)
            lines.append(f"obj {crossing.block} {words}")
        return lines
