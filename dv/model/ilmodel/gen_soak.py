import numpy as np

from . import geometry as geo
from . import monitor as mon
from . import physics
from . import regs
from . import traffic
from .case import ALL_LINKS
from .chip import ModelError
from .gen_monitor import TEST_PULSE, committed, link_registers, rates, spy_control
from .gen_power import full_crossing, low_crossing
from .gen_readout import ACCEPT, ReadoutCase, accept_gaps, readout_value
from .readout import (ACCEPT_FIRST, ACCEPT_LAST, RO_ACCEPT_COUNT, RO_DROP_COUNT,
                      RO_WINDOW_ERROR_COUNT, Ready)

SOAK_TESTS = {}

CZ, RESYNC = 1, 2

ORBIT = 400
SHIFT_LENGTHS = (250, 450)
RETUNE_GAP = (250, 400)
FAULT_EPISODE = 30
POLL_EVERY = 3
IRQ_EVERY = 10
IRQ_PHASE = 2
READOUT_EVERY = 4

# A readout read set up at phase p completes in cycles t + p + 2 to t + p + 8, so one at phase
# 1 of the slot before an accept at t(s) completes by t(s), before the counters can change,
# and one at phase 3 of the accept slot from t(s) + 5, after they have.
BEFORE_PHASE = 1
AFTER_PHASE = 3
SELFCHECK = 1 << 8

# plane 2 is forced low from phase 0 two slots after the crossing for 27 cycles, which covers
# its flag cycles t(N) + 20 to t(N) + 41 and touches those of the two crossings on each side
FORCE_PLANE = 2
FORCE_DELAY = 2
FORCE_CYCLES = 27
FORCE_QUIET = 3

# A read of IRQ_STATUS is not pinned down for 63 cycles after a crossing with a link error, so
# reads and clears keep this many blocks behind every such crossing and every forced
# self-check mismatch.
LINK_ERROR_BLOCKS = 8

# The model takes an accept as kept whenever the stream runs, so the generator checks that the
# derandomizer keeps this margin when the sink takes one beat in DRAIN_CYCLES cycles, well below
# the random pattern's one beat in two, and starts an event only COPY_CYCLES after its accept.
DRAIN_CYCLES = 3
COPY_CYCLES = 64


def candidate(rng, settings):
    """One core tower with an EM code that gives it the class of the self-check threshold
    under the retuned menu, so that every plane flags its region, or None where the menu
    gives no tower that class."""
    for _ in range(20):
        row = int(rng.integers(geo.HALO, geo.ROWS - geo.HALO))
        column = int(rng.integers(geo.HALO, geo.COLS - geo.HALO))
        for code in rng.permutation(np.arange(1, 0xFF)):
            raw = traffic.empty()
            traffic.put(raw, row, column, int(code))
            result = physics.process(raw, np.zeros(geo.LINKS, dtype=np.int64), settings)
            if result.region_eflag.reshape(geo.PLANES, -1)[1].any():
                return raw
    return None


def test(function):
    SOAK_TESTS[function.__name__] = function
    return function


def helpers():
    # gen imports this module for its test table, so its generators are taken at run time
    from . import gen
    return gen


class Day:
    """One run of a working day: traffic shifts, menu retunes, link faults, accepts, monitoring
    and a restart with accepts pending, laid out as slot blocks and then given their accesses."""

    def __init__(self, name, seed):
        self.gen = helpers()
        self.case = ReadoutCase(name, seed, Ready("random", 0, 0))
        self.case.stim = mon.Stimulus()
        self.rng = self.case.rng
        self.full = geo.CURRENT is geo.FULL
        self.slots = []
        self.segment_of = []
        self.crossing = []
        self.booked = {}
        self.segment_first = {}
        self.irq_blocks = []
        self.stray_blocks = []
        self.cz_blocks = set()
        self.accept_blocks = set()
        self.error_blocks = set()
        self.commit_blocks = []
        self.selfcheck_commits = []
        self.forced = []
        self.readout_pairs = []
        self.silent_blocks = set()
        self.shadow = {}
        self.accepts = []
        self.counts = {"retunes": 0, "shadow writes": 0, "refused writes": 0,
                       "in-block monitoring accesses": 0, "IRQ_STATUS accesses": 0,
                       "spy captures": 0, "link errors": 0, "readout counter reads": 0}
        self.groups = self.gen.reconfig_groups(self.rng)
        self.pick_links()

    # links with a scripted fault, the others take random errors

    def pick_links(self):
        rng = self.rng
        chosen = rng.choice(geo.LINKS, size=3, replace=False)
        self.dropped, self.moved, self.masked = (int(link) for link in chosen)
        self.erring = [link for link in range(geo.LINKS) if link not in chosen]
        self.case.notes.append(f"link {self.dropped} drops and returns, link {self.moved} moves "
                               f"one word later, link {self.masked} is masked and unmasked")

    # traffic

    def shifts(self, length):
        """Alternating low and full occupancy, starting low."""
        plan, start, mode = [], 0, "low"
        while start < length:
            plan.append((start, mode))
            start += int(self.rng.integers(*SHIFT_LENGTHS))
            mode = "full" if mode == "low" else "low"
        return plan

    def raw(self, mode):
        return low_crossing(self.rng) if mode == "low" else full_crossing(self.rng)

    # layout of the slot blocks

    def emit_segment(self, segment, length, faults):
        """Crossings of one run from its crossing-zero, with the scripted link faults."""
        case = self.case
        shifts = self.shifts(length)
        self.case.notes.append(f"run {segment}: {length} crossings, shifts "
                               + ", ".join(f"{mode} from {start}" for start, mode in shifts))
        mode = shifts[0][1]
        first = len(self.slots)
        self.segment_first[segment] = first
        for number in range(length):
            for start, kind in shifts:
                if start == number:
                    mode = kind
            for link, skew in faults["skew"].get(number, ()):
                case.skew[link] = skew
            fc = CZ if number % ORBIT == 0 else 0
            silent = faults["silent"].get(number, ())
            links = [link for link in ALL_LINKS if link not in silent]
            slot = case.slot(self.raw(mode), fc=fc, links=links,
                             comment=f"run {segment}, crossing {number}, {mode}"
                             if number % 50 == 0 or fc else "")
            block = self.add(slot, segment, True)
            if silent:
                self.silent_blocks.add(block)
            if fc:
                self.cz_blocks.add(block)
            for action in faults["edit"].get(number, ()):
                if action(slot):
                    self.error_blocks.add(block)
                    self.counts["link errors"] += 1
        return first

    def add(self, slot, segment, crossing):
        self.slots.append(slot)
        self.segment_of.append(segment)
        self.crossing.append(crossing)
        return len(self.slots) - 1

    def faults(self, length, episodes, drop=None, move=None):
        """Random CRC and crossing-number errors in episodes, a link that breaks in mid-frame
        and is silent until shortly before a crossing-zero, and a link whose frames come one
        word later from some crossing on."""
        rng = self.rng
        plan = {"skew": {}, "silent": {}, "edit": {}}

        def edit(number, action):
            plan["edit"].setdefault(number, []).append(action)

        for start in episodes:
            for number in range(start, start + FAULT_EPISODE):
                for link in rng.choice(self.erring, size=int(rng.integers(0, 3)), replace=False):
                    edit(number, self.error(int(link), int(rng.integers(0, 3))))
        if drop is not None:
            back = (drop // ORBIT + 1) * ORBIT
            edit(drop, lambda slot: self.break_frame(slot, self.dropped))
            for number in range(drop + 1, back - 5):
                plan["silent"].setdefault(number, set()).add(self.dropped)
        if move is not None:
            old = int(self.case.skew[self.moved])
            new = old + 1 if old < geo.MAX_SKEW else old
            if new == old:
                # a frame cannot come earlier than the one before it ends, so a link at the
                # largest skew is silent for one crossing and returns at skew 0
                plan["silent"].setdefault(move, set()).add(self.moved)
                new = 0
            plan["skew"].setdefault(move, []).append((self.moved, new))
            self.case.notes.append(f"link {self.moved} moves from skew {old} to {new} at "
                                   f"crossing {move}")
        return plan

    def error(self, link, kind):
        def apply(slot):
            frame = self.case.frame(slot, link)
            if kind in (0, 2):
                frame.crcxor = int(self.rng.integers(1, 0x10000))
            if kind in (1, 2):
                frame.bcid ^= 1 << int(self.rng.integers(0, 12))
            return True
        return apply

    @staticmethod
    def break_frame(slot, link):
        for frame in slot.frames:
            if frame.link == link:
                frame.gaps = (3, 4, 5, 6, 7, 8)
        return False

    # accesses

    def free(self, block, count=1):
        return all(index < len(self.slots) and self.crossing[index] and index not in self.booked
                   and self.segment_of[index] == self.segment_of[block]
                   for index in range(block, block + count))

    def next_free(self, block, count=1, test=None):
        start = block
        while block < len(self.slots):
            if self.free(block, count) and (test is None or test(block)):
                return block
            block += 1
        raise ModelError(f"{self.case.name}: no free blocks left from block {start}")

    def book(self, first, count, label):
        for block in range(first, first + count):
            self.booked[block] = label

    def write(self, block, phase, address, data, err=0):
        self.case.apb_write(self.slots[block], phase, address, data, err=err)

    def read(self, block, phase, address, data=None, err=None):
        return self.case.apb_read(self.slots[block], phase, address, data, err)

    def quiet(self, block):
        """A block in which IRQ_STATUS and the control counters are pinned down."""
        if block in self.cz_blocks or block in self.accept_blocks:
            return False
        if any(stray <= block <= stray + 1 for stray in self.stray_blocks):
            return False
        if any(block - LINK_ERROR_BLOCKS <= error <= block for error in self.error_blocks):
            return False
        if any(block - LINK_ERROR_BLOCKS <= forced <= block for forced in self.forced):
            return False
        if any(commit - 1 <= block <= commit + 1 for commit in self.commit_blocks):
            return False
        return block >= self.segment_first[self.segment_of[block]] + 2

    # readout

    def place_accepts(self, first, length, start):
        """Accepts at one per 40 crossings on average, at least three apart."""
        number = start
        gaps = iter(accept_gaps(self.rng, length))
        while number < length - 2:
            block = first + number
            self.slots[block].fc |= ACCEPT
            self.accept_blocks.add(block)
            self.accepts.append(3)
            number += int(next(gaps))

    def readout_choice(self, late):
        if not self.full:
            return (4, 2) if self.rng.random() < 0.25 else (4, 1)
        latency = int(self.rng.choice((20, 40, 60) if late else (40, 120, 300, 470)))
        return latency, int(self.rng.integers(1, 4))

    # menu retunes

    def retune_values(self, step, late):
        """Shadow values of one retune. Every retune changes the e/gamma classes or planes."""
        classes, planes, selfcheck, bands, selfcheck_off = self.groups[:5]
        quiet, thresholds = self.groups[7], self.groups[8]
        kind = step % 5
        values = {}
        if kind == 0:
            values.update(classes())
            values.update(planes())
        elif kind == 1:
            values.update(classes())
            values[regs.READOUT] = readout_value(*self.readout_choice(late))
            values.update(self.mask_values({self.masked}))
        elif kind == 2:
            values.update(selfcheck())
            values.update(quiet())
        elif kind == 3:
            values.update(planes())
            values.update(classes())
            values[regs.READOUT] = readout_value(*self.readout_choice(late))
            values.update(self.mask_values(set()))
        else:
            values.update(selfcheck_off())
            values.update(bands())
            values.update(thresholds())
            if self.full:
                values.update(self.groups[9]())
        return values

    def mask_values(self, links):
        mask = sum(1 << link for link in links)
        return {regs.link_mask(word): mask >> (32 * word) & 0xFFFF_FFFF
                for word in range(-(-geo.LINKS // 32))}

    def retune(self, block, values, comment, correction=False):
        """Shadow writes four per block, a commit request with a refused write, and the resync
        one to three blocks later. A correction follows with a second request whose resync is
        deferred."""
        pending = list(values.items())
        writes = -(-len(pending) // 4)
        wait = int(self.rng.integers(0, 3))
        span = writes + 1 + wait + 1 + 2 + (6 if correction else 0)

        def clear(first):
            return not any(first <= zero < first + span for zero in self.cz_blocks)

        first = self.next_free(block, span, clear)
        self.book(first, span, comment)
        for index in range(writes):
            for phase in (1, 3, 5, 7):
                if pending:
                    address, value = pending.pop(0)
                    self.write(first + index, phase, address, value, err=0)
                    self.counts["shadow writes"] += 1
        request = first + writes
        self.slots[request].comment = comment
        victim = next(address for address in values if address != regs.PLANE_CTRL)
        self.write(request, 1, regs.CTRL, regs.CTRL_COMMIT_REQUEST)
        self.read(request, 3, regs.CTRL, 1, 0)
        self.write(request, 5, victim, values[victim] ^ 0x3, err=1)
        self.read(request, 7, victim, regs.readback(victim, values[victim]), 0)
        self.counts["refused writes"] += 1
        resync = request + 1 + wait
        self.slots[resync].fc |= RESYNC
        self.shadow.update(values)
        if values.get(regs.PLANE_CTRL, 0) & SELFCHECK:
            self.selfcheck_commits.append((resync, dict(self.shadow)))
        self.read(resync + 1, 3, regs.CTRL, 0, 0)
        self.read(resync + 2, 1, regs.STATUS)
        self.commit_blocks.append(resync)
        self.counts["retunes"] += 1
        if correction:
            # the second request comes two slots after the commit, so its resync is deferred
            # to six slots after it
            seed = int(self.rng.integers(10, 200))
            self.shadow[regs.JET_SEED] = seed
            self.write(resync + 2, 3, regs.JET_SEED, seed, err=0)
            self.write(resync + 2, 5, regs.CTRL, regs.CTRL_COMMIT_REQUEST)
            self.slots[resync + 3].fc |= RESYNC
            self.read(resync + 4, 1, regs.STATUS)
            self.read(resync + 4, 3, regs.DEFER_COUNT)
            self.read(resync + 7, 1, regs.JET_SEED, seed, 0)
            self.commit_blocks.append(resync + 6)
            self.counts["shadow writes"] += 1
            self.counts["retunes"] += 1
        return first + span

    def retunes(self, first, length, late, corrections=()):
        block = first + int(self.rng.integers(*RETUNE_GAP)) // 2
        step = 0
        while block < first + length - 60:
            values = self.retune_values(self.counts["retunes"], late)
            block = self.retune(block, values, f"retune {self.counts['retunes']}",
                                step in corrections)
            block += int(self.rng.integers(*RETUNE_GAP))
            step += 1

    # spy buffer

    def spy(self, block, control, pulse=None, error=None, reads=16):
        """Arm the buffer, trigger it, read SPY_STATUS after the capture and some of its
        words in later blocks."""
        arm = self.next_free(block, 1, lambda at: not any(
            at - 4 <= other <= at + 1 for other in self.error_blocks))
        self.book(arm, 1, "spy arming")
        self.write(arm, 0, mon.SPY_CTRL, control, err=0)
        start = arm + 1
        if pulse is not None:
            tick = self.next_free(arm + pulse, 1, lambda at: at not in self.accept_blocks
                                  and at not in self.cz_blocks)
            self.slots[tick].fc |= TEST_PULSE
            self.book(tick, 1, "test pulse")
            start = tick + 1
        if error is not None:
            start = error + 1
        done = start + mon.SPY_SLOTS + 2
        status = self.next_free(done)
        self.book(status, 1, "spy status")
        self.read(status, 0, mon.SPY_STATUS)
        self.read_spy_words(status + 1, reads)
        self.counts["spy captures"] += 1
        return status

    def read_spy_words(self, block, count):
        for _ in range(count):
            block = self.next_free(block)
            self.book(block, 1, "spy data")
            slot = int(self.rng.integers(0, mon.SPY_SLOTS))
            word = int(self.rng.integers(0, geo.PHASES))
            link = int(self.rng.integers(0, mon.SPY_LINKS))
            self.read(block, 0, mon.spy_data(slot, word, link))
            block += 1

    def spy_on_error(self, block):
        """Arm for the first link error on the input links around a link that then errs."""
        link = int(self.rng.choice(self.erring))
        base = (link - 1) % geo.LINKS
        arm = self.next_free(block, 8, lambda at: not any(
            at - 6 <= other <= at + 8 for other in self.error_blocks))
        error = arm + 5
        self.case.frame(self.slots[error], link).crcxor = 0x0400
        self.error_blocks.add(error)
        self.counts["link errors"] += 1
        # the error of block `error` is released at t + 20, so the capture starts two slots on
        return self.spy(arm, spy_control(2, 1, base), error=error + 2)

    def stray_zero(self, block):
        """A crossing-zero off phase 0, which the chip ignores and counts."""
        block = self.next_free(block, 1, lambda at: at not in self.accept_blocks
                               and at not in self.cz_blocks)
        self.book(block, 1, "stray crossing-zero")
        self.slots[block].fcat.append((5, CZ))
        self.slots[block].comment = "crossing-zero at phase 5"
        self.stray_blocks.append(block)

    # monitoring and control reads

    def irq_accesses(self, first, length, every):
        block = first + every
        while block < first + length:
            found = next((at for at in range(block, first + length)
                          if self.free(at) and self.quiet(at)), None)
            if found is None:
                break
            self.book(found, 1, "interrupt status")
            self.irq_blocks.append(found)
            self.read(found, 1, regs.IRQ_STATUS)
            if self.rng.random() < 0.5:
                self.write(found, 3, regs.IRQ_STATUS, int(self.rng.choice((0x04, 0x01, 0xFF))))
                self.read(found, 5, regs.IRQ_STATUS)
                self.counts["IRQ_STATUS accesses"] += 2
            else:
                self.read(found, 3, regs.COMMIT_COUNT)
                self.read(found, 5, regs.REFUSED_COUNT)
                if self.rng.random() < 0.3:
                    self.write(found, 7, regs.REFUSED_COUNT, 0)
            self.counts["IRQ_STATUS accesses"] += 1
            block = found + every

    def polls(self, first, length):
        faulty = [self.dropped, self.moved, self.masked]
        polls = [mon.link_status(link) for link in range(geo.LINKS)]
        for link in faulty:
            polls += list(link_registers(link))
        polls += [mon.hot_map(word) for word in range(mon.MAP_WORDS)]
        polls += [mon.OCCUPANCY, mon.SPY_STATUS, mon.SELFCHECK_STATUS, mon.SELFCHECK_COUNT,
                  mon.eg_rate(1), mon.JET_RATE, mon.HOT_CTRL]
        position = 0
        for block in range(first, first + length, POLL_EVERY):
            if not self.free(block):
                continue
            self.book(block, 1, "poll")
            self.counts["in-block monitoring accesses"] += 1
            draw = self.rng.random()
            if draw < 0.05:
                link = int(self.rng.choice(self.erring))
                counter = int(self.rng.choice(list(link_registers(link))[:3]))
                self.write(block, 0, counter, 0, err=0)
                continue
            if draw < 0.07:
                self.write(block, 0, mon.link_status(int(self.rng.integers(0, geo.LINKS))), 0,
                           err=1)
                continue
            self.read(block, 0, polls[position % len(polls)])
            position += 1

    # self-check mismatch

    def force_mismatch(self, segment):
        """Plane 2 forced low over the flags of one crossing with candidates, after the first
        commit of the run that sets self-check mode with a threshold that some tower can reach,
        and before the next commit. The crossings around it are empty, so the force meets no
        other flags."""
        for resync, shadow in self.selfcheck_commits:
            if self.segment_of[resync] != segment:
                continue
            raw = candidate(self.rng, committed(shadow))
            if raw is not None:
                break
        else:
            return None
        later = [commit for commit in self.commit_blocks if commit > resync]
        span = 2 * FORCE_QUIET + 1

        def clean(first):
            return not any(block in self.error_blocks or block in self.silent_blocks
                           or block in self.cz_blocks for block in range(first, first + span))

        first = self.next_free(resync + 12, span, clean)
        if later and first + span > later[0] - 1:
            raise ModelError(f"{self.case.name}: no room for the self-check force before the "
                             f"commit at block {later[0]}")
        self.book(first, span, "self-check force")
        forced = first + FORCE_QUIET
        for block in range(first, first + span):
            self.replace_traffic(self.slots[block], raw if block == forced else traffic.empty())
        mon.force_flags(self.slots[forced + FORCE_DELAY], 0, FORCE_PLANE, FORCE_CYCLES)
        self.slots[forced].comment = "self-check mismatch forced"
        self.forced.append(forced)
        return forced

    @staticmethod
    def replace_traffic(slot, raw):
        """New payload words for every frame of a slot, the frame and its faults kept."""
        words = geo.pack_links(raw)
        for frame in slot.frames:
            new = np.where(geo.WORD_USED[frame.link], words[frame.link],
                           np.array(frame.words, dtype=np.uint32))
            frame.words = tuple(int(word) for word in new)

    def check_mismatches(self):
        model = self.case.model
        for forced in self.forced:
            crossing = next(crossing for crossing in model.crossings if crossing.block == forced)
            if not crossing.settings.selfcheck or not crossing.physics.region_eflag[0].any():
                raise ModelError(f"{self.case.name}: the crossing of block {forced} is not in "
                                 "self-check mode with candidates, so the force shows nothing")
        causes = len(model.monitor.irq_events[regs.IRQ_SELFCHECK])
        if causes != len(self.forced):
            raise ModelError(f"{self.case.name}: {causes} self-check mismatches for "
                             f"{len(self.forced)} forces")

    # readout counters while the slot runs

    def readout_reads(self, first, length):
        """A readout counter read on each side of the window of every few accepts."""
        counters = (RO_ACCEPT_COUNT, RO_ACCEPT_COUNT, RO_WINDOW_ERROR_COUNT, RO_DROP_COUNT)
        chosen = sorted(block for block in self.accept_blocks
                        if first < block < first + length - 1)
        for number, block in enumerate(chosen[::READOUT_EVERY]):
            if not self.free(block - 1, 3):
                continue
            self.book(block - 1, 3, "readout counters")
            address = counters[number % len(counters)]
            before = self.read(block - 1, BEFORE_PHASE, address)
            after = self.read(block, AFTER_PHASE, address)
            self.readout_pairs.append((block, before, after))
            self.counts["readout counter reads"] += 2

    def check_readout_reads(self):
        """Each pair of reads completes just outside the window of its accept."""
        starts = self.case.model.timeline.block_start
        for block, before, after in self.readout_pairs:
            accept = starts[block]
            if before.latest > accept + ACCEPT_FIRST - 1 or after.access < accept + ACCEPT_LAST + 1:
                raise ModelError(f"{self.case.name}: the readout reads around block {block} "
                                 "meet the window of its accept")

    # stops

    def restart(self, block, drain_accepts):
        """CTRL.RESTART in the last crossing of a run and its six drain slots, with accepts in
        some of them, then two waiting blocks."""
        self.book(block, 1, "restart")
        self.write(block, 3, regs.CTRL, regs.CTRL_RESTART)
        segment = self.segment_of[block]
        for number in range(1, 7):
            fc = ACCEPT if number in drain_accepts else 0
            slot = self.case.idle_slot(fc=fc, comment=f"drain {number}"
                                       + (", accept" if fc else ""))
            self.add(slot, segment, False)
            if fc:
                self.accepts.append(3)
        for _ in range(2):
            self.add(self.case.idle_slot(comment="waiting"), segment, False)

    def waiting_reads(self, spy_words):
        stim = self.case.stim
        for address in (RO_ACCEPT_COUNT, RO_WINDOW_ERROR_COUNT, RO_DROP_COUNT,
                        regs.COMMIT_COUNT, regs.DEFER_COUNT, regs.REFUSED_COUNT,
                        regs.CZ_IGNORED_COUNT, regs.STATUS, regs.IRQ_STATUS):
            stim.read(address)
        stim.write(RO_ACCEPT_COUNT, 0)
        stim.write(RO_WINDOW_ERROR_COUNT, 0)
        stim.read(RO_ACCEPT_COUNT)
        for link in range(geo.LINKS):
            for address in link_registers(link):
                stim.read(address)
        for address in rates() + [mon.hot_map(word) for word in range(mon.MAP_WORDS)]:
            stim.read(address)
        for address in (mon.OCCUPANCY, mon.HOT_CTRL, mon.SELFCHECK_STATUS, mon.SELFCHECK_COUNT,
                        mon.SPY_CTRL, mon.SPY_STATUS):
            stim.read(address)
        for index in spy_words:
            stim.read(mon.SPY_DATA + 4 * index)

    def derandomizer_margin(self):
        """Occupancy of the derandomizer with a slow sink, at every accept."""
        capacity = 4 * geo.DERAND_EVENTS
        held = []
        sink = 0
        worst = 0
        for event in self.case.readout.events:
            if event.dropped:
                raise ModelError(f"{self.case.name}: accept {event.number} is dropped")
            size = 1 if event.error else event.window
            occupancy = sum(size for end, size in held if end > event.cycle)
            worst = max(worst, occupancy + size)
            if occupancy + size > capacity:
                raise ModelError(f"{self.case.name}: with one beat in {DRAIN_CYCLES} cycles the "
                                 f"accept at cycle {event.cycle} would not fit beside "
                                 f"{occupancy} crossings")
            start = max(sink, event.cycle + COPY_CYCLES)
            sink = start + DRAIN_CYCLES * len(event.beats)
            held.append((sink, size))
        return worst


def irq_checks(day):
    """Blocks of the first build of a day in which the irq output is pinned down at
    IRQ_PHASE: IRQ_STATUS of the control unit unchanged for the cycles before, and no
    monitoring cause in its window."""
    model = day.case.model
    monitor = model.monitor
    changes = [first for address, first, _, _ in model.control.windows
               if address == regs.IRQ_STATUS]
    changes += [cycle + 1 for cycle, _ in model.control.irq_clears]
    candidates = set(day.irq_blocks)
    candidates |= {block for block in range(len(day.slots)) if day.crossing[block]
                   and block % IRQ_EVERY == 0}
    chosen = []
    for block in sorted(candidates):
        cycle = model.timeline.block_start[block] + IRQ_PHASE
        if any(cycle - 2 * mon.IRQ_LAG - 2 <= change <= cycle for change in changes):
            continue
        if any(monitor.irq_bit(bit, cycle, mon.IRQ_LAG) is None for bit in mon.IRQ_BITS):
            continue
        chosen.append(block)
    return chosen


def working_day(name, seed, lengths, irq_blocks=()):
    day = Day(name, seed)
    case, rng, stim = day.case, day.rng, day.case.stim
    gen = day.gen
    first_length, second_length = lengths

    # configuration before the first crossing-zero
    settings = gen.menu_settings(rng)
    latency, window = (100, 2) if day.full else (4, 1)
    settings[regs.READOUT] = readout_value(latency, window)
    case.start(settings)
    day.shadow.update(settings)
    case.skew = gen.spread_skews(rng)
    hot_window, hot_threshold = 32, 24
    stim.write(mon.HOT_CTRL, hot_threshold << 16 | hot_window)
    stim.write(regs.IRQ_ENABLE, 0xFF)
    stim.read(mon.HOT_CTRL)
    stim.read(regs.IRQ_ENABLE, 0xFF, 0)
    case.notes.append(f"READOUT L {latency} W {window} at the start, HOT_CTRL window "
                      f"{hot_window} threshold {hot_threshold}")

    # first run: a drop, a moved link, a mask and unmask, two spy captures, a restart
    episodes = [int(length * share) for length, share in
                ((first_length, 0.12), (first_length, 0.45), (first_length, 0.8))]
    plan = day.faults(first_length, episodes, drop=int(first_length * 0.27),
                      move=int(first_length * 0.6))
    first = day.emit_segment(0, first_length, plan)
    last = first + first_length - 1
    day.restart(last, drain_accepts=(1, 4))
    day.place_accepts(first, first_length, 2)
    day.retunes(first, first_length, late=False, corrections=(1,))
    day.force_mismatch(0)
    day.spy(first + int(first_length * 0.35), spy_control(1, 0), pulse=4)
    capture = day.spy_on_error(first + int(first_length * 0.7))
    if capture >= last - 40:
        raise ModelError(f"{name}: the link error capture ends too close to the restart")
    day.readout_reads(first, first_length)
    day.irq_accesses(first, first_length, 37)
    day.polls(first, first_length)

    # while waiting: readout and monitoring counters, every word of the error capture, a new
    # hot-tower window and a commit of READOUT for the next run
    day.waiting_reads(range(mon.SPY_WORDS))
    stim.write(mon.SELFCHECK_STATUS, 0xFF)
    stim.write(mon.SELFCHECK_COUNT, 0)
    stim.read(mon.SELFCHECK_STATUS)
    stim.read(mon.SELFCHECK_COUNT)
    stim.write(mon.HOT_CTRL, 3 << 16 | 20)
    latency, window = (30, 2) if day.full else (4, 1)
    stim.write(regs.READOUT, readout_value(latency, window))
    stim.write(regs.class_cfg(3), 1 << 16 | 40)
    day.shadow.update({regs.READOUT: readout_value(latency, window),
                       regs.class_cfg(3): 1 << 16 | 40})
    stim.write(regs.CTRL, regs.CTRL_COMMIT_REQUEST)
    stim.read(regs.CTRL, 0, 0)
    stim.read(regs.READOUT, readout_value(latency, window), 0)
    stim.idle(4)
    for link in range(0, geo.LINKS, 4):
        case.skew[link] = (case.skew[link] + 5) % (geo.MAX_SKEW + 1)

    # second run: the links come back at new skews, retunes with self-check, a spy capture
    plan = day.faults(second_length, [int(second_length * 0.25), int(second_length * 0.75)])
    first = day.emit_segment(1, second_length, plan)
    last = first + second_length - 1
    day.book(last, 1, "last crossing")
    day.write(last, 2, regs.CTRL, regs.CTRL_RESTART)
    for number in range(6):
        day.add(case.idle_slot(comment=f"drain {number + 1}"), 1, False)
    day.place_accepts(first, second_length - 1, latency + 8)
    day.stray_zero(first + int(second_length * 0.4))
    day.retunes(first, second_length, late=True)
    day.force_mismatch(1)
    day.spy(first + int(second_length * 0.5), spy_control(0, 0), reads=8)
    day.readout_reads(first, second_length)
    day.irq_accesses(first, second_length, 41)
    day.polls(first, second_length)
    stim.idle(case.drain_cycles(day.accepts, "random"))
    spy_words = [index for index in range(mon.SPY_WORDS) if index % 5 == 0]
    day.waiting_reads(spy_words)
    stim.end(24)
    for block in irq_blocks:
        mon.check_irq(day.slots[block], IRQ_PHASE)

    case.run()
    if not day.forced:
        raise ModelError(f"{name}: no run commits self-check mode, so no mismatch is forced")
    day.check_mismatches()
    day.check_readout_reads()
    worst = day.derandomizer_margin()
    case.notes.append(case.model.monitor.note())
    case.notes.append(", ".join(f"{count} {what}" for what, count in day.counts.items())
                      + f", {len(day.commit_blocks)} commits planned")
    case.notes.append(f"derandomizer at most {worst} of {4 * geo.DERAND_EVENTS} crossings with "
                      f"one beat in {DRAIN_CYCLES} cycles")
    if irq_blocks:
        case.notes.append(f"irq checked in {len(irq_blocks)} blocks")
    case.notes.append("plane 2 forced low in self-check mode for the crossings of blocks "
                      + ", ".join(str(block) for block in day.forced))
    return day


def checked_day(name, seed, lengths):
    """The day is built twice from its seed, the second time with irq checks where the first
    run of the model pins the output down."""
    first = working_day(name, seed, lengths)
    return working_day(name, seed, lengths, irq_checks(first)).case


@test
def soak():
    return checked_day("soak", 1201, (2400, 1600))


@test
def soak_short():
    return checked_day("soak_short", 1202, (1500, 900))
