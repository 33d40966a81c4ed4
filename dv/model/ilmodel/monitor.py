import bisect

import numpy as np

from . import geometry as geo
from . import physics
from . import regs
from . import stim
from .stim import DONT_CARE, StimulusError

# register map
LINK_BASE = 0x1000
EG_RATE = 0x1400
JET_RATE = 0x1420
HOT_CTRL = 0x1500
HOT_MAP = 0x1504
OCCUPANCY = 0x1530
SELFCHECK_STATUS = 0x1600
SELFCHECK_COUNT = 0x1604
SPY_CTRL = 0x1700
SPY_STATUS = 0x1704
INJECT_CTRL = 0x1800
INJECT_SELECT = 0x1804
SPY_DATA = 0x2000
PATTERN = 0x4000

HOT_CTRL_RESET = 0x0800_1000
LINK_STATUS_RESET = 0x0F03
SPY_CTRL_MASK = 0xFF0F
SPY_SLOTS = 16
SPY_LINKS = 4
SPY_WORDS = SPY_SLOTS * geo.PHASES * SPY_LINKS
LINK_STRIDE = 36

SPY_ARMED = 1 << 0
SPY_DONE = 1 << 1
INJECT_ENABLE = 1 << 0
INJECT_EVERY = 1 << 1
TEST_PULSE = 1 << 3

# a monitoring access takes at most MAX_WAITS wait states. A read is pinned down only when its register holds one value
# in every cycle in which it can complete.
MAX_WAITS = 7

# cycles after t(N) in which a released crossing changes the registers
LINK_FIRST, LINK_LAST = 21, 26
HOT_FIRST, HOT_LAST = 21, 30
RATE_FIRST, RATE_LAST = 41, 50
RELEASE = 20
PATTERN_HOLD = 28

# region flags of crossing N are on the region interface somewhere in these cycles after t(N)
FLAGS_FIRST, FLAGS_LAST = 20, 41

# the specification does not bound these. A spy word is taken as written within a slot of its
# port cycle, and DONE as set within a slot of the last word.
SPY_SETTLE = geo.PHASES

# irq may show IRQ_STATUS & IRQ_ENABLE of any of the IRQ_LAG cycles before it, so
# IRQ_ENABLE must hold for twice as long.
IRQ_LAG = 3


IRQ_BITS = (regs.IRQ_LINK_ERROR, regs.IRQ_SELFCHECK, regs.IRQ_SPY_DONE, regs.IRQ_HOT_TOWER)
CONTROL_IRQ_BITS = (regs.IRQ_COMMIT_DONE, regs.IRQ_CZ_IGNORED, regs.IRQ_DERAND_OVERFLOW,
                    regs.IRQ_WINDOW_ERROR)


def link_crc_count(link):
    return LINK_BASE + 16 * link


def link_bcid_count(link):
    return LINK_BASE + 16 * link + 4


def link_down_count(link):
    return LINK_BASE + 16 * link + 8


def link_status(link):
    return LINK_BASE + 16 * link + 12


def eg_rate(plane):
    return EG_RATE + 4 * (plane - 1)


def hot_map(word):
    return HOT_MAP + 4 * word


def inject_select(word):
    return INJECT_SELECT + 4 * word


def spy_data(slot, word, link):
    return SPY_DATA + 4 * (LINK_STRIDE * slot + 4 * word + link)


def pattern(word, link):
    return PATTERN + 4 * (LINK_STRIDE * word + link)


def _register_table():
    """address: (access, implemented bits, reset value)"""
    table = {}
    for link in range(geo.LINKS):
        table[link_crc_count(link)] = ("RC", 0xFFFF_FFFF, 0)
        table[link_bcid_count(link)] = ("RC", 0xFFFF_FFFF, 0)
        table[link_down_count(link)] = ("RC", 0xFFFF_FFFF, 0)
        table[link_status(link)] = ("RO", 0x0F07, LINK_STATUS_RESET)
    # planes that the build does not have read 0
    for plane in range(1, geo.FULL.planes + 1):
        table[eg_rate(plane)] = ("RC", 0xFFFF_FFFF, 0)
    table[JET_RATE] = ("RC", 0xFFFF_FFFF, 0)
    table[HOT_CTRL] = ("RW", 0xFFFF_FFFF, HOT_CTRL_RESET)
    # words past the core towers stay mapped and read 0
    for word in range(8):
        table[hot_map(word)] = ("RO", 0xFFFF_FFFF if word < MAP_WORDS else 0, 0)
    table[OCCUPANCY] = ("RO", 0xFFFF_FFFF, 0)
    table[SELFCHECK_STATUS] = ("W1C", (1 << geo.PLANES) - 2, 0)
    table[SELFCHECK_COUNT] = ("RC", 0xFFFF_FFFF, 0)
    table[SPY_CTRL] = ("RW", SPY_CTRL_MASK, 0)
    table[SPY_STATUS] = ("RO", 0x3, 0)
    table[INJECT_CTRL] = ("RW", 0x3, 0)
    # select bits exist for the links of the build only
    table[inject_select(0)] = ("RW", (1 << min(geo.LINKS, 32)) - 1, 0)
    table[inject_select(1)] = ("RW", (1 << max(geo.LINKS - 32, 0)) - 1, 0)
    for index in range(SPY_WORDS):
        table[SPY_DATA + 4 * index] = ("RO", 0xFFFF_FFFF, None)
    for word in range(8):
        for link in range(geo.LINKS):
            table[pattern(word, link)] = ("RW", 0xFFFF_FFFF, 0)
    return table


REGISTERS = {}


def _rebuild():
    global PATTERN_WORDS, MAP_WORDS
    PATTERN_WORDS = 8 * geo.LINKS
    MAP_WORDS = (geo.CORE * geo.CORE + 31) // 32
    REGISTERS.clear()
    REGISTERS.update(_register_table())


if hasattr(geo, "follow"):
    geo.follow(_rebuild)
else:
    _rebuild()


def name(address):
    address &= 0xFFFC
    if LINK_BASE <= address < LINK_BASE + 16 * geo.LINKS:
        kind = ("LINK_CRC_COUNT", "LINK_BCID_COUNT", "LINK_DOWN_COUNT", "LINK_STATUS")
        return f"{kind[(address >> 2) & 3]}[{(address - LINK_BASE) // 16}]"
    if SPY_DATA <= address < SPY_DATA + 4 * SPY_WORDS:
        index = (address - SPY_DATA) // 4
        return f"SPY_DATA[{index // 36}][{index % 36 // 4}][{index % 4}]"
    if PATTERN <= address < PATTERN + 32 * LINK_STRIDE:
        index = (address - PATTERN) // 4
        return f"PATTERN[{index // LINK_STRIDE}][{index % LINK_STRIDE}]"
    names = {EG_RATE + 4 * p: f"EG_RATE[{p + 1}]" for p in range(geo.FULL.planes)}
    names.update({hot_map(q): f"HOT_MAP[{q}]" for q in range(8)})
    names.update({JET_RATE: "JET_RATE", HOT_CTRL: "HOT_CTRL", OCCUPANCY: "OCCUPANCY",
                  SELFCHECK_STATUS: "SELFCHECK_STATUS", SELFCHECK_COUNT: "SELFCHECK_COUNT",
                  SPY_CTRL: "SPY_CTRL", SPY_STATUS: "SPY_STATUS", INJECT_CTRL: "INJECT_CTRL",
                  inject_select(0): "INJECT_SELECT[0]", inject_select(1): "INJECT_SELECT[1]"})
    return names.get(address, regs.name(address))


def min_waits(address):
    address &= 0xFFFC
    if SPY_DATA <= address < SPY_DATA + 4 * SPY_WORDS or (
            PATTERN <= address < PATTERN + 32 * LINK_STRIDE):
        return 2
    return 1


def place(access):
    """Completion cycles of an access whose setup cycle is set, and the first free cycle."""
    access.access = access.setup + 1
    access.latest = access.access
    if regs.region_of(access.addr) == "mon":
        access.access += min_waits(access.addr)
        # what follows a blocking access waits for it, so only its first cycle counts
        access.latest = access.access if access.blocking else access.setup + 1 + MAX_WAITS
    free = access.latest + 1
    if access.waits is not None:
        pin(access)
    return free


def pin(access):
    """A keyed access completes after exactly its given wait states. The model runs once per
    wait count, and what follows is placed as after the longest, the same in every run."""
    if access.blocking or not min_waits(access.addr) <= access.waits <= MAX_WAITS:
        raise StimulusError(f"{name(access.addr)}: {access.waits} wait states cannot be "
                            "pinned")
    access.access = access.latest = access.setup + 1 + access.waits


# stimulus lines of this unit, carried on the slot blocks

class Stimulus(stim.Stimulus):
    """A stimulus whose slot blocks may carry force_flags and irq lines."""

    def render(self):
        lines = []
        for item in self.items:
            single = stim.Stimulus()
            single.items = [item]
            lines.append(single.render().rstrip("\n"))
            for phase, plane, cycles in getattr(item, "flag_forces", ()):
                lines.append(f"force_flags {phase} {plane} {cycles}")
            for check in getattr(item, "irq_checks", ()):
                if check[1] is None and check[2]:
                    continue
                if check[1] is None:
                    raise StimulusError("an irq check was left unfilled")
                lines.append(f"irq {check[0]} {check[1]}")
        return "\n".join(lines) + "\n"


def force_flags(slot, phase, plane, cycles):
    if not hasattr(slot, "flag_forces"):
        slot.flag_forces = []
    slot.flag_forces.append((phase, plane, cycles))


def check_irq(slot, phase, value=None, optional=False):
    """An irq check. An optional one is dropped where the model does not pin irq down."""
    if not hasattr(slot, "irq_checks"):
        slot.irq_checks = []
    slot.irq_checks.append([phase, value, optional])


class Masked:
    """A read expectation that checks only the bits in which every possible value agrees."""

    def __init__(self, values):
        values = sorted(values)
        differ = 0
        for value in values[1:]:
            differ |= value ^ values[0]
        self.mask = ~differ & 0xFFFF_FFFF
        self.data = values[0] & self.mask

    def __format__(self, spec):
        return f"{self.data:{spec}}/{self.mask:{spec}}"


class Choice(frozenset):
    """Values of a change whose outcome the specification leaves to the timing."""


def _constant(value):
    return lambda old: value


class History:
    """Values of one register, each change placed somewhere in a window of cycles.

    On a register with meets (a counter or a W1C register) a software write and a change of
    the unit may fall in overlapping windows. Either order can then happen, and in a common
    cycle the write comes first, as the requests-that-meet rules give: the counter reads the
    step and a set bit stays set. Such a history is tangled, and its reads are found by trying
    every cycle of every change in the overlapping windows."""

    def __init__(self, address, value, meets=False):
        self.address = address
        self.initial = value
        self.value = value
        self.changes = []
        self.meets = meets
        self.tangled = False
        self.clusters = None

    def set(self, first, last, value, hard=False, write=False, step=None):
        if value == self.value and not hard and not self.meets:
            return
        # changes of the unit come in crossing order, but a write may fall on either side
        if self.changes and first <= self.changes[-1][1] and not hard and (
                write != self.changes[-1][3]):
            if not self.meets or self.changes[-1][5]:
                raise StimulusError(f"{name(self.address)} changes twice in cycles "
                                    f"{self.changes[-1][0]}..{last} in an order the model "
                                    "cannot pin down")
            self.tangled = True
        self.changes.append((first, last, value, write, step or _constant(value), hard))
        self.value = value
        self.clusters = None

    def possible(self, first, last):
        """Values a read completing in one of the cycles first to last can return."""
        if self.tangled:
            return self.possible_tangled(first, last)
        settled = None
        found = set()
        for index, (begin, end, value, *_) in enumerate(self.changes):
            if end < first:
                settled = index
                continue
            if begin > last:
                break
            found.add(value)
        found.add(self.changes[settled][2] if settled is not None else self.initial)
        return found

    # tangled histories

    def group(self):
        """Changes in clusters, each as (first, last, changes). A change joins the clusters
        that hold a change of the other kind (write or unit) with an overlapping window, and
        every cluster after them. Otherwise it starts a cluster of its own, and is ordered after
        the changes before it."""
        if self.clusters is None:
            self.clusters = []
            for change in self.changes:
                if change[5] and self.clusters and change[0] <= self.clusters[-1][1]:
                    raise StimulusError(f"{name(self.address)}: a reset in cycles "
                                        f"{change[0]}..{change[1]} meets another change")
                joined = None
                for index in range(len(self.clusters) - 1, -1, -1):
                    if self.clusters[index][1] < change[0] - 64:
                        break
                    if any(other[3] != change[3] and other[0] <= change[1]
                           and change[0] <= other[1] for other in self.clusters[index][2]):
                        joined = index
                if joined is None:
                    self.clusters.append((change[0], change[1], [change]))
                    continue
                merged = [member for cluster in self.clusters[joined:] for member in cluster[2]]
                merged.append(change)
                self.clusters[joined:] = [(min(member[0] for member in merged),
                                           max(member[1] for member in merged), merged)]
        return self.clusters

    @staticmethod
    def timings(changes):
        """Every placement of the changes in their windows: writes keep their order, and so do
        the changes of the unit."""
        placements = [[]]
        for change in changes:
            extended = []
            for placed in placements:
                floor = change[0]
                for index in range(len(placed) - 1, -1, -1):
                    if changes[index][3] == change[3]:
                        floor = max(floor, placed[index])
                        break
                extended += [placed + [cycle] for cycle in range(floor, change[1] + 1)]
            placements = extended
            if len(placements) > 200_000:
                raise StimulusError("too many placements of overlapping changes to try")
        return placements

    @staticmethod
    def run_cluster(changes, cycles, start):
        """Every list of (cycle, value after it) of one placement from a start value, writes
        first in a common cycle. A change whose value is a Choice gives a list per value."""
        order = sorted(range(len(changes)), key=lambda index: (cycles[index],
                                                               not changes[index][3], index))
        runs = [(start, [])]
        for index in order:
            extended = []
            for value, steps in runs:
                after = changes[index][4](value)
                for option in (after if isinstance(after, Choice) else (after,)):
                    extended.append((option, steps + [(cycles[index], option)]))
            runs = extended
        return [steps for _, steps in runs]

    def possible_tangled(self, first, last):
        states = {self.initial}
        found = set()
        reach = None
        for low, high, changes in self.group():
            if low > last:
                break
            if high < first:
                states = {steps[-1][1] for placed in self.timings(changes) for start in states
                          for steps in self.run_cluster(changes, placed, start)}
                reach = high
                continue
            if first <= low:
                found |= states
            ends = set()
            for placed in self.timings(changes):
                for start in states:
                    for steps in self.run_cluster(changes, placed, start):
                        ends.add(steps[-1][1])
                        for cycle in range(max(first, low), min(last, high) + 1):
                            before = [value for at, value in steps if at < cycle]
                            found.add(before[-1] if before else start)
                            upto = [value for at, value in steps if at <= cycle]
                            found.add(upto[-1] if upto else start)
            states = ends
            reach = high
        if reach is None or last > reach:
            found |= states
        return found


class Monitor:
    """Monitoring registers, spy buffer and pattern injection, from the crossings of a run."""

    def __init__(self, model):
        self.model = model
        self.timeline = model.timeline
        self.control = model.control
        self.blocks = model.stimulus.blocks()
        self.histories = {}
        self.irq_events = {bit: [] for bit in IRQ_BITS}
        self.branches = [(self.histories, self.irq_events)]
        self.decisions = {}
        self.open = []
        self.spy_ends = []
        self.reads = {"checked": 0, "masked": 0, "unsettled": 0}
        self.checks = []
        self.forces = []
        for block, slot in enumerate(self.blocks):
            start = self.timeline.block_start[block]
            for phase, plane, cycles in getattr(slot, "flag_forces", ()):
                if not 2 <= plane <= geo.PLANES or cycles < 1:
                    raise StimulusError(f"block {block}: force_flags of plane {plane}")
                # a released variable keeps the forced value until its next assignment
                self.forces.append((plane, start + phase, start + phase + cycles))
            for check in getattr(slot, "irq_checks", ()):
                self.checks.append((start + check[0], check))
        self.control.watch = {cycle - lag for cycle, _ in self.checks
                              for lag in range(2 * IRQ_LAG + 1)}
        self.control.snapshots = {}
        self.resets = [first for first, _ in self.timeline.resets]
        # "early" or "late" places every INJECT_CTRL and INJECT_SELECT write whose completion
        # may fall on either side of a slot start, which otherwise stops the generator
        self.inject_order = getattr(model, "inject_order", None)
        self.irq_reads = {"checked": 0, "masked": 0}
        self.irq_pins = {"pinned": 0, "open": 0}
        self.control_causes = None

    # register values

    def history(self, address):
        history = self.histories.get(address)
        if history is None:
            history = History(address, REGISTERS[address][2],
                              meets=REGISTERS[address][0] in ("RC", "W1C"))
            self.histories[address] = history
        return history

    def value(self, address):
        return self.history(address).value

    def set(self, address, first, last, value, hard=False, write=False, step=None):
        self.history(address).set(first, last, value, hard, write, step)

    def set_choice(self, address, first, last, values):
        """A change to one of several values, left open by the specification."""
        if len(values) == 1:
            self.set(address, first, last, next(iter(values)))
            return
        history = self.history(address)
        history.tangled = True
        choice = Choice(values)
        history.set(first, last, min(values), step=lambda old: choice)

    def bump(self, address, first, last, amount=1):
        if amount:
            self.set(address, first, last, min(self.value(address) + amount, 0xFFFF_FFFF),
                     step=lambda old: min(old + amount, 0xFFFF_FFFF))

    def cut_at(self, cycle, first, last):
        """A change of a crossing started before a reset is lost if it falls in the reset."""
        for reset in self.resets:
            if cycle < reset <= last:
                return None if first >= reset else (first, reset - 1)
        return first, last

    # pattern injection, before the physics of every crossing

    def inject(self):
        writes = [access for access in self.control.mon_accesses if access.write]
        items = [(self.inject_completion(access), 0, access) for access in writes]
        items += [(crossing.cycle, 1, crossing) for crossing in self.model.crossings]
        items += [(reset, -1, None) for reset in self.resets]
        items.sort(key=lambda item: (item[0], item[1]))
        state = self.inject_reset()
        injected_cycles = []
        for _, kind, item in items:
            if kind == -1:
                state = self.inject_reset()
                continue
            if kind == 0:
                self.inject_write(state, item)
                continue
            crossing = item
            for access in writes if self.inject_order is None else ():
                if access.access <= crossing.cycle < access.latest and (
                        access.addr & 0xFFFC) in (INJECT_CTRL, inject_select(0), inject_select(1)):
                    raise StimulusError(f"the write of {name(access.addr)} completing in cycles "
                                        f"{access.access}..{access.latest} may or may not apply "
                                        f"to the crossing at {crossing.cycle}")
            crossing.own_status = crossing.status.copy()
            crossing.injected = np.zeros(geo.LINKS, dtype=bool)
            control = state["ctrl"]
            pulse = self.timeline.fast.get(crossing.cycle, 0) & TEST_PULSE
            if not control & INJECT_ENABLE or not (control & INJECT_EVERY or pulse):
                continue
            chosen = state["select"].copy()
            if not chosen.any():
                continue
            words = state["pattern"].T.astype(np.uint32)
            crossing.injected = chosen
            crossing.status = crossing.status.copy()
            crossing.status[chosen] = geo.STATUS_GOOD
            towers = np.isin(geo.TOWER_LINK, np.flatnonzero(chosen))
            crossing.raw = np.where(towers, geo.unpack_links(words, chosen), crossing.raw).astype(
                np.uint32)
            state["last"] = crossing.cycle
            injected_cycles.append(crossing.cycle)
        self.injected = injected_cycles

    def inject_completion(self, access):
        if self.inject_order == "early" and (access.addr & 0xFFFC) in (
                INJECT_CTRL, inject_select(0), inject_select(1)):
            return access.access
        return access.latest

    def inject_reset(self):
        return {"ctrl": 0, "select": np.zeros(geo.LINKS, dtype=bool),
                "pattern": np.zeros((8, geo.LINKS), dtype=np.int64), "last": None, "history": []}

    def inject_write(self, state, access):
        address = access.addr & 0xFFFC
        data, strobe = access.data, access.strb
        if address == INJECT_CTRL:
            state["ctrl"] = regs.merge(state["ctrl"], data, strobe, 0x3)
            state["history"].append((access.access, access.latest, state["ctrl"]))
        elif address in (inject_select(0), inject_select(1)):
            word = (address - INJECT_SELECT) // 4
            links = range(32 * word, min(32 * word + 32, geo.LINKS))
            old = sum(1 << (link - 32 * word) for link in links if state["select"][link])
            value = regs.merge(old, data, strobe, REGISTERS[address][1])
            for link in links:
                state["select"][link] = bool(value >> (link - 32 * word) & 1)
        elif address in REGISTERS and PATTERN <= address < PATTERN + 32 * LINK_STRIDE:
            verdicts = {self.pattern_refused(state, cycle) for cycle in
                        (access.access, access.latest)}
            if len(verdicts) > 1:
                raise StimulusError(f"the write of {name(address)} in cycles {access.access}.."
                                    f"{access.latest} may or may not be refused")
            access.refused = verdicts.pop()
            if not access.refused:
                index = (address - PATTERN) // 4
                word, link = divmod(index, LINK_STRIDE)
                old = int(state["pattern"][word, link])
                state["pattern"][word, link] = regs.merge(old, data, strobe, 0xFFFF_FFFF)

    def pattern_refused(self, state, cycle):
        enabled = state["ctrl"] & INJECT_ENABLE
        for first, last, value in state["history"]:
            if first <= cycle <= last:
                raise StimulusError(f"a PATTERN write at cycle {cycle} meets an INJECT_CTRL "
                                    "write whose completion is not pinned down")
        held = state["last"] is not None and cycle <= state["last"] + PATTERN_HOLD
        return bool(enabled or held)

    # the run, once every crossing has its physics

    def run(self):
        model = self.model
        events = []
        for reset in self.resets:
            events.append((reset, 0, "reset", reset))
        for access in self.control.mon_accesses:
            events.append((access.access, 1, "access", access))
        self.hot_accesses = [access for access in self.control.mon_accesses
                             if access.write and access.addr & 0xFFFC == HOT_CTRL]
        self.hot_writes = [(access.access, access.latest) for access in self.hot_accesses]
        for crossing in model.crossings:
            window = self.cut_at(crossing.cycle, crossing.cycle + LINK_FIRST,
                                 crossing.cycle + LINK_LAST)
            hot = self.cut_at(crossing.cycle, crossing.cycle + HOT_FIRST,
                              crossing.cycle + HOT_LAST)
            if window:
                events.append((crossing.cycle + RELEASE, 2, "link", (crossing, window, hot)))
            window = self.cut_at(crossing.cycle, crossing.cycle + RATE_FIRST,
                                 crossing.cycle + RATE_LAST)
            if window:
                events.append((window[0], 3, "rate", (crossing, window)))
            if np.isin(crossing.status, (geo.STATUS_CRC, geo.STATUS_BCID)).any():
                release = crossing.cycle + RELEASE
                if self.cut_at(crossing.cycle, release, release):
                    events.append((release, 4, "error", release))
        for slot in self.control.slots:
            events.append((slot.cycle, 5, "slot", slot))
        events.sort(key=lambda event: (event[0], event[1]))

        self.obj_port = {}
        for crossing in model.crossings:
            first = crossing.cycle + geo.LATENCY
            if any(crossing.cycle < reset <= first + geo.PHASES - 1 for reset in self.resets):
                continue
            for word in range(geo.PHASES):
                self.obj_port[first + word] = [crossing.words[9 * link + word] for link in range(4)]

        # A spy trigger that meets its arming write may count or not. The first run counts
        # every such trigger, and one more run for each leaves that one out. This covers every
        # outcome because each capture ends before the next trigger that meets a write, which
        # is checked.
        self.branches = []
        keys = None
        for decisions in [{}] + [None] * 64:
            if decisions is None:
                if not keys:
                    break
                decisions = {keys.pop(0): False}
            self.decisions = decisions
            self.open = []
            self.spy_ends = []
            self.histories = {}
            self.irq_events = {bit: [] for bit in IRQ_BITS}
            self.reset(None)
            for _, _, kind, item in events:
                getattr(self, "on_" + kind)(item)
            self.branches.append((self.histories, self.irq_events))
            if keys is None:
                keys = list(self.open)
                met = set(keys)
                starts = sorted(cycle for _, cycle in keys)
                for start, following in zip(starts, starts[1:]):
                    ends = [end for end in self.spy_ends if end > start]
                    if not ends or ends[0] >= following:
                        raise StimulusError(f"the spy capture after the trigger at cycle {start} "
                                            "runs into the next trigger that meets a write")
            elif not set(self.open) <= met:
                raise StimulusError("a spy trigger meets an arming write only when another "
                                    "trigger is left out")
            if decisions:
                (what, cycle), = decisions
                later = [start for start in starts if start > cycle]
                ends = [end for end in self.spy_ends if end > cycle]
                if later and (not ends or ends[0] >= later[0]):
                    raise StimulusError(f"the spy capture after the {what} at cycle {cycle} "
                                        "runs into the next trigger that meets a write")
        if keys:
            raise StimulusError("more spy triggers meet arming writes than the model tries")
        for access in self.control.mon_accesses:
            if not access.write:
                self.read(access)
        for cycle, check in self.checks:
            check[1] = self.irq_pin(cycle, check[1], check[2])

    def reset(self, cycle):
        for address, history in self.histories.items():
            if cycle is not None:
                history.set(cycle, cycle, REGISTERS[address][2], hard=True)
        self.counts = np.zeros(geo.CORE * geo.CORE, dtype=np.int64)
        self.window = 0
        self.hot = np.zeros(geo.CORE * geo.CORE, dtype=bool)
        self.hot_alternatives = []
        self.spy = {"ctrl": 0, "armed": False, "at": None, "next": None,
                    "capture": None, "error": None}

    def on_reset(self, cycle):
        self.reset(cycle)

    # apb

    def on_access(self, access):
        address = access.addr & 0xFFFC
        entry = REGISTERS.get(address)
        if not access.write:
            return
        first, last = access.access + 1, access.latest + 1
        if access.waits is not None:
            # a keyed write is placed in its own cycle, where it comes before a change of the
            # unit in that cycle, as the meets in one cycle give
            first = last = access.access
        err = 0
        if entry is None or entry[0] == "RO":
            err = 1
        elif entry[0] == "RC":
            self.set(address, first, last, 0, write=True)
        elif entry[0] == "W1C":
            low = regs.merge(0, access.data, access.strb, entry[1])
            self.set(address, first, last, self.value(address) & ~low, write=True,
                     step=lambda old: old & ~low)
        elif PATTERN <= address < PATTERN + 32 * LINK_STRIDE:
            if access.refused:
                err = 1
            else:
                self.set(address, first, last,
                         regs.merge(self.value(address), access.data, access.strb, entry[1]),
                         write=True)
        elif address == SPY_CTRL:
            self.spy_write(access, first, last)
        elif address == HOT_CTRL:
            self.set(address, first, last,
                     regs.merge(self.value(address), access.data, access.strb, entry[1]),
                     write=True)
            self.counts[:] = 0
            self.window = 0
        else:
            self.set(address, first, last,
                     regs.merge(self.value(address), access.data, access.strb, entry[1]),
                     write=True)
        expect_err(access, err)

    def read(self, access):
        address = access.addr & 0xFFFC
        entry = REGISTERS.get(address)
        if entry is None:
            fill(access, 0, 1)
            return
        histories = [branch[0].get(address) or History(address, entry[2])
                     for branch in self.branches]
        found = set().union(*(history.possible(access.access, access.latest)
                              for history in histories))
        tangled = len(histories) > 1 or histories[0].tangled
        if tangled and len(found) > 1 and None not in found:
            value = Masked(found)
            if value.mask:
                self.reads["masked"] += 1
                fill(access, value, 0)
                return
        if len(found) == 1 and None not in found:
            value = found.pop()
            if address == SPY_CTRL:
                value &= SPY_CTRL_MASK
            self.reads["checked"] += 1
            fill(access, value, 0)
        else:
            self.reads["unsettled"] += 1
            fill(access, DONT_CARE, 0)

    # link counters, status, hot towers and occupancy

    def on_link(self, item):
        crossing, (first, last), (hot_first, hot_last) = item
        release = crossing.cycle + RELEASE
        single = self.single_window(release, hot_last)
        for start, end in self.hot_writes:
            if start <= release < end and not single:
                raise StimulusError(f"a HOT_CTRL write completing in cycles {start}..{end} may "
                                    f"come before or after the release at {release}")
        status = crossing.status
        own = getattr(crossing, "own_status", status)
        for link in range(geo.LINKS):
            code = int(status[link])
            if code == geo.STATUS_CRC:
                self.bump(link_crc_count(link), first, last)
            elif code == geo.STATUS_BCID:
                self.bump(link_bcid_count(link), first, last)
            elif code == geo.STATUS_DOWN:
                self.bump(link_down_count(link), first, last)
            skew = 0xF if own[link] in (geo.STATUS_DOWN, geo.STATUS_MASKED) else int(
                crossing.skew[link])
            self.set(link_status(link), first, last, skew << 8 | code)
        if np.isin(status, (geo.STATUS_CRC, geo.STATUS_BCID)).any():
            self.irq_events[regs.IRQ_LINK_ERROR].append((first, last))

        core = crossing.raw[geo.HALO:geo.ROWS - geo.HALO, geo.HALO:geo.COLS - geo.HALO]
        active = core.ravel() != 0
        old_map = self.hot.copy()
        self.counts += active
        self.window += 1
        control = self.value(HOT_CTRL)
        window, threshold = control & 0xFFFF, control >> 16
        if single:
            self.single_update(active, release, hot_first, hot_last)
            return
        if self.hot_alternatives:
            raise StimulusError(f"the crossing at {crossing.cycle} uses a hot map that the "
                                "model does not pin down")
        if window and self.window >= window:
            for start, end in self.hot_writes:
                if release < start <= hot_last:
                    raise StimulusError(f"a HOT_CTRL write completing in cycles {start}..{end} "
                                        f"meets the map update of the crossing at "
                                        f"{crossing.cycle}")
            hot = (self.counts >= threshold) if threshold else np.zeros_like(self.hot)
            if (hot & ~self.hot).any():
                self.irq_events[regs.IRQ_HOT_TOWER].append((hot_first, hot_last))
            self.hot = hot
            for word in range(MAP_WORDS):
                bits = sum(1 << bit for bit in range(min(32, hot.size - 32 * word))
                           if hot[32 * word + bit])
                self.set(hot_map(word), hot_first, hot_last, bits)
            self.counts[:] = 0
            self.window = 0
        self.set(OCCUPANCY, hot_first, hot_last, int((active & ~old_map).sum()))

    def single_window(self, release, hot_last):
        """Whether a window of one crossing is in force around a crossing, with every HOT_CTRL
        write near it keeping the value. Every crossing then ends a window, and a write that
        meets one only decides whether that map update is made."""
        control = self.value(HOT_CTRL)
        if control & 0xFFFF != 1:
            return False
        near = [access for access in self.hot_accesses
                if access.access <= hot_last and access.latest + 1 > release - geo.PHASES]
        return all(access.data == control and access.strb == 0xF for access in near)

    def single_update(self, active, release, hot_first, hot_last):
        """The map update of a window of one crossing, which a HOT_CTRL write completing after
        the release and no later than the update cancels."""
        threshold = self.value(HOT_CTRL) >> 16
        maps = [self.hot] + self.hot_alternatives
        occupancy = {int((active & ~old).sum()) for old in maps}
        self.set_choice(OCCUPANCY, hot_first, hot_last, occupancy)
        lost = kept = False
        near = [(start, end) for start, end in self.hot_writes
                if end > release and start <= hot_last]
        for start, end in near:
            lost = True
            kept = kept or start <= release or end > hot_first
        kept = kept or not near
        new = (active.astype(np.int64) >= threshold) if threshold else np.zeros_like(self.hot)
        rising = {bool((new & ~old).any()) for old in maps}
        if kept and True in rising:
            certain = not lost and rising == {True}
            self.irq_events[regs.IRQ_HOT_TOWER].append((hot_first, hot_last, certain))
        if kept and not lost:
            outcomes = [new]
        elif kept:
            outcomes = [new] + maps
        else:
            outcomes = maps
        unique = []
        for candidate in outcomes:
            if not any((candidate == other).all() for other in unique):
                unique.append(candidate)
        self.hot, self.hot_alternatives = unique[0], unique[1:]
        for word in range(MAP_WORDS):
            values = {sum(1 << bit for bit in range(min(32, candidate.size - 32 * word))
                          if candidate[32 * word + bit]) for candidate in unique}
            self.set_choice(hot_map(word), hot_first, hot_last, values)
        self.counts[:] = 0
        self.window = 0

    # rate counters and self-check

    def on_rate(self, item):
        crossing, (first, last) = item
        flags = crossing.physics.region_eflag.copy()
        for plane, begin, end in self.forces:
            covers = begin <= crossing.cycle + FLAGS_FIRST and crossing.cycle + FLAGS_LAST <= end
            touches = begin <= crossing.cycle + FLAGS_LAST + 1 and crossing.cycle + FLAGS_FIRST <= end + 1
            if covers:
                flags[plane - 1] = False
            elif touches and flags[plane - 1].any():
                raise StimulusError(f"force_flags of plane {plane} in cycles {begin}..{end} covers "
                                    f"part of the crossing at {crossing.cycle}, which has flags "
                                    "in that plane")
        for plane in range(1, geo.PLANES + 1):
            self.bump(eg_rate(plane), first, last, int(flags[plane - 1].sum()))
        towers = crossing.physics.towers
        self.bump(JET_RATE, first, last, len(physics.jets(towers, crossing.settings)))
        if crossing.settings.selfcheck:
            differ = 0
            for plane in range(2, geo.PLANES + 1):
                if (flags[plane - 1] != flags[0]).any():
                    differ |= 1 << (plane - 1)
            if differ:
                self.set(SELFCHECK_STATUS, first, last, self.value(SELFCHECK_STATUS) | differ,
                         step=lambda old: old | differ)
                self.bump(SELFCHECK_COUNT, first, last)
                self.irq_events[regs.IRQ_SELFCHECK].append((first, last))

    # spy buffer

    def spy_write(self, access, first, last):
        spy = self.spy
        value = regs.merge(spy["ctrl"], access.data, access.strb, SPY_CTRL_MASK)
        if not access.strb & 1:
            if spy["armed"]:
                raise StimulusError("a SPY_CTRL write without byte 0 while armed changes the "
                                    "settings of a capture in a way the model does not pin down")
            spy["ctrl"] = value
            self.set(SPY_CTRL, first, last, value, write=True)
            return
        spy["ctrl"] = value
        spy["capture"] = None
        spy["next"] = None
        spy["error"] = None
        if value & 1:
            spy["armed"] = True
            spy["at"] = (access.access, access.latest)
            self.set(SPY_STATUS, first, last, SPY_ARMED, write=True)
            self.set(SPY_CTRL, first, last, value, write=True)
        else:
            spy["armed"] = False
            self.set(SPY_STATUS, first, last, self.value(SPY_STATUS) & ~SPY_ARMED, write=True)
            self.set(SPY_CTRL, first, last, value, write=True)

    def after_arming(self, cycle, what):
        """Whether an event at cycle comes after the arming write completes. An event in the
        cycle of the completion does not count. Where the write may complete before the event
        or in its cycle or after it, the branch decides."""
        early, late = self.spy["at"]
        if early < cycle <= late:
            key = (what, cycle)
            if key not in self.decisions:
                self.open.append(key)
            return self.decisions.get(key, True)
        return cycle > late

    def on_error(self, release):
        spy = self.spy
        if spy["armed"] and spy["capture"] is None and spy["next"] is None and (
                spy["ctrl"] >> 1 & 3) == 2 and spy["error"] is None:
            if self.after_arming(release, "link error release"):
                spy["error"] = release

    def on_slot(self, slot):
        spy = self.spy
        if not spy["armed"]:
            return
        trigger = spy["ctrl"] >> 1 & 3
        if spy["capture"] is None:
            start = False
            if spy["next"] is not None:
                start = True
            elif trigger == 0:
                start = self.after_arming(slot.cycle, "phase 0")
            elif trigger == 1 and self.timeline.fast.get(slot.cycle, 0) & TEST_PULSE:
                if self.after_arming(slot.cycle, "test pulse"):
                    spy["next"] = slot.cycle
                return
            elif trigger == 2 and spy["error"] is not None:
                start = True
            if not start:
                return
            spy["capture"] = 0
            spy["next"] = None
        q = spy["capture"]
        base = spy["ctrl"] >> 8 & 0xFF
        for word in range(geo.PHASES):
            cycle = slot.cycle + word
            if spy["ctrl"] >> 3 & 1:
                values = [int(self.timeline.data[cycle, (base + n) % geo.LINKS])
                          for n in range(SPY_LINKS)]
            else:
                values = self.obj_port.get(cycle, [None] * SPY_LINKS)
            for n in range(SPY_LINKS):
                self.set(spy_data(q, word, n), cycle, cycle + SPY_SETTLE, values[n], hard=True)
        spy["capture"] = q + 1
        if spy["capture"] == SPY_SLOTS:
            done = slot.cycle + geo.PHASES - 1
            spy["armed"] = False
            spy["capture"] = None
            spy["ctrl"] &= ~1
            self.set(SPY_STATUS, done, done + SPY_SETTLE, SPY_DONE)
            self.set(SPY_CTRL, done, done + SPY_SETTLE, spy["ctrl"] & ~1)
            self.irq_events[regs.IRQ_SPY_DONE].append((done, done + SPY_SETTLE))
            self.spy_ends.append(done)

    # interrupts

    def irq_bit(self, bit, cycle, lag=0):
        """1 or 0 for the bit of IRQ_STATUS held at cycle, None where it is not pinned down."""
        states = {self.irq_branch(branch[1][bit], bit, cycle, lag) for branch in self.branches}
        return states.pop() if len(states) == 1 else None

    def irq_branch(self, events, bit, cycle, lag):
        floor = max([first for first in self.resets if first <= cycle], default=-1)
        clears = [at for at, bits in self.control.irq_clears if bits & bit and at < cycle]
        # a clear completing at cycle c holds from c + 1, so a cause set at c is cleared
        floor = max([at + 1 for at in clears] + [floor])
        certain = possible = False
        for first, last, *maybe in events:
            if first >= floor and last + lag < cycle and maybe in ([], [True]):
                certain = True
            if last >= floor and first <= cycle:
                possible = True
        if certain:
            return 1
        return None if possible else 0

    def irq_read_bit(self, events, bit, cycle):
        """Values of one bit that a read of IRQ_STATUS completing at cycle can give.

        A cause sets the bit in one cycle of its window, a clearing write completing at c
        clears it from c + 1, and a read in the cycle of the set may see either value. A clear
        and a set in one cycle leave the bit set. Each cause is taken on its own, so a bit is
        1 if one cause can survive to the read and 0 if every cause can miss it. Only the last
        clear or reset up to the read matters."""
        kills = self.irq_kills(bit)
        index = bisect.bisect_right(kills, cycle)
        kill = kills[index - 1] if index else None
        firsts, ordered, span = self.irq_order(events)
        found = set()
        missed = True
        for position in range(bisect.bisect_right(firsts, cycle) - 1, -1, -1):
            first, last, *maybe = ordered[position]
            if kill is not None and first < kill - span:
                break
            if kill is None or last >= kill:
                found.add(1)
            if maybe in ([], [True]) and last < cycle and (kill is None or first >= kill):
                missed = False
            if 1 in found and not missed:
                break
        if missed:
            found.add(0)
        return found

    def irq_kills(self, bit):
        """Sorted cycles from which a clearing write or a reset has cleared the bit."""
        cache = self.__dict__.setdefault("kill_cache", {})
        if bit not in cache:
            cache[bit] = sorted([at + 1 for at, bits in self.control.irq_clears if bits & bit]
                                + self.resets)
        return cache[bit]

    def irq_order(self, events):
        """Causes sorted by their first cycle, with the longest window, taken once per list."""
        cache = self.__dict__.setdefault("order_cache", {})
        key = id(events)
        if key not in cache or cache[key][0] is not events:
            ordered = sorted(events, key=lambda event: event[0])
            span = max((event[1] - event[0] for event in ordered), default=0)
            cache[key] = (events, [event[0] for event in ordered], ordered, span)
        return cache[key][1:]

    def control_irq_events(self):
        """Causes of the control and readout bits, each cut at a reset that follows it."""
        if self.control_causes is None:
            self.control_causes = {bit: [] for bit in CONTROL_IRQ_BITS}
            for bits, first, last in self.control.irq_causes:
                window = self.cut_at(first - 1, first, last)
                for bit in CONTROL_IRQ_BITS:
                    if bits & bit and window:
                        self.control_causes[bit].append(window)
        return self.control_causes

    def irq_values(self, cycle):
        """Values of each bit of IRQ_STATUS that a read completing at cycle can give."""
        causes = self.control_irq_events()
        values = {bit: self.irq_read_bit(causes[bit], bit, cycle) for bit in CONTROL_IRQ_BITS}
        for bit in IRQ_BITS:
            values[bit] = set().union(*(self.irq_read_bit(branch[1][bit], bit, cycle)
                                        for branch in self.branches))
        return values

    def irq_status(self, cycle, value):
        """IRQ_STATUS as read at cycle, masked on the bits that the timing leaves open. The
        control unit gives its value without the meets, so its bits are worked out again."""
        values = {0}
        for bit, found in self.irq_values(cycle).items():
            values = {old | bit * state for old in values for state in found}
        if len(values) == 1:
            self.irq_reads["checked"] += 1
            return values.pop()
        self.irq_reads["masked"] += 1
        return Masked(values)

    def irq_pin(self, cycle, given, optional=False):
        """irq at cycle, which follows IRQ_STATUS & IRQ_ENABLE of one of the IRQ_LAG cycles
        before it or of the cycle itself, or None for an optional check it does not pin down."""
        seen = {self.control.snapshots.get(cycle - lag) for lag in range(2 * IRQ_LAG + 1)}
        if None in seen:
            raise StimulusError(f"irq check at cycle {cycle} inside a reset")
        enable = {enable for _, enable in seen}
        result = None
        if len(enable) == 1:
            enable = enable.pop()
            levels = set()
            for lag in range(IRQ_LAG + 1):
                values = self.irq_values(cycle - lag)
                if any(1 in found for bit, found in values.items() if bit & enable):
                    levels.add(1)
                if all(0 in found for bit, found in values.items() if bit & enable):
                    levels.add(0)
            if len(levels) == 1:
                result = levels.pop()
        if result is None:
            if optional:
                self.irq_pins["open"] += 1
                return None
            raise StimulusError(f"irq check at cycle {cycle} near a change of IRQ_STATUS or "
                                "IRQ_ENABLE")
        self.irq_pins["pinned"] += 1
        if given is not None and given != result:
            raise StimulusError(f"irq check at cycle {cycle}: the case expects {given}, the "
                                f"model gives {result}")
        return result

    def note(self):
        masked = f", {self.reads['masked']} masked" if self.reads["masked"] else ""
        if len(self.branches) > 1:
            masked += (f", {len(self.branches) - 1} spy triggers that may meet their arming "
                       "write")
        return (f"monitoring reads: {self.reads['checked']} checked{masked}, "
                f"{self.reads['unsettled']} unsettled (x), {len(self.injected)} injected "
                "crossings")


def fill(access, data, err):
    for field_name, value in (("data", data), ("err", err)):
        given = getattr(access, field_name)
        if given is None:
            setattr(access, field_name, value)
        elif given != DONT_CARE and value != DONT_CARE and given != value:
            raise StimulusError(f"read of {name(access.addr)} at cycle {access.access}: the case "
                                f"expects {field_name} {given:x}, the model gives {value:x}")


def expect_err(access, err):
    if access.err is None:
        access.err = err
    elif access.err != DONT_CARE and access.err != err:
        raise StimulusError(f"write of {name(access.addr)} at cycle {access.access}: the case "
                            f"expects pslverr {access.err}, the model gives {err}")
