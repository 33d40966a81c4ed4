import argparse
import math
import sys
import time
from pathlib import Path

import numpy as np

from . import geometry as geo
from . import regs
from . import traffic
from .case import ALL_LINKS, Case
from .chip import Model
from .gen_align import ALIGN_TESTS
from .gen_cycle import CYCLE_TESTS
from .gen_hot import HOT_TESTS
from .gen_meet_ctl import META_TESTS
from .gen_meet_waits import WAITS_TESTS
from .gen_pileup import PILEUP_TESTS
from .gen_pileup_retune import PILEUP_RETUNE_TESTS
from .gen_power import power_tests
from .gen_monitor import MONITOR_TESTS
from .gen_pileup_physics import PILEUP_PHYSICS_TESTS
from .gen_readout import READOUT_TESTS
from .gen_restart import RESTART_TESTS
from .gen_retune import RETUNE_TESTS
from .gen_soak import SOAK_TESTS
from .gen_sparse import SPARSE_TESTS
from .gen_trigger import TRIGGER_TESTS
from .stim import Frame, parse

TESTS = {}


def test(function):
    TESTS[function.__name__] = function
    return function


# settings

def menu_settings(rng):
    """A running menu: an extra quiet level at code 3, its plane off, banded ratio cuts."""
    values = {}
    classes = {1: (6, True), 2: (14, True), 3: (30, False), 4: (30, True), 5: (90, True),
               6: (250, True)}
    for code, (threshold, electron) in classes.items():
        values[regs.class_cfg(code)] = int(electron) << 16 | threshold
    values[regs.QUIET_BOUND] = 5
    for index, edge in enumerate((10, 25, 60, 150, 400)):
        values[regs.band_edge(index)] = edge
    for band, cut in enumerate((128, 96, 64, 48, 32, 24)):
        values[regs.ratio_cut(band)] = cut
    values[regs.PLANE_CTRL] = 0x3F & ~(1 << 2) | 1 << 16
    values[regs.JET_SEED] = 40
    values[regs.SUM_THRESHOLD] = 3
    for row in range(geo.ROWS):
        em = int(rng.integers(880, 1024))
        had = int(rng.integers(700, 1024))
        values[regs.row_factor(row)] = had << 16 | em
    for column in range(geo.CORE):
        angle = 2 * math.pi * (column + 0.5) / geo.CORE
        cos = round(1023 * math.cos(angle))
        sin = round(1023 * math.sin(angle))
        values[regs.col_factor(column)] = (sin & 0xFFF) << 16 | (cos & 0xFFF)
    last = geo.GROUPS - 1
    word = regs.geom_mask(last // 32)
    values[regs.geom_mask(0)] = 1 << 0
    values[word] = values.get(word, 0) | 1 << last % 32
    return values


# traffic

def moderate(rng, raw=None):
    raw = traffic.empty() if raw is None else raw
    first, last = geo.HALO - 1, geo.ROWS - geo.HALO + 1
    traffic.noise(rng, raw, float(rng.choice([0.02, 0.05, 0.1])), top=3)
    for _ in range(int(rng.integers(0, 5))):
        partner = [None, (0, 1), (1, 0), (1, 1), (0, -1)][int(rng.integers(5))]
        energy = float(np.exp(rng.uniform(np.log(5), np.log(700))))
        traffic.shower(rng, raw, int(rng.integers(first, last)), int(rng.integers(first, last)),
                       energy, partner, had_share=float(rng.choice([0, 0, 0.05, 0.8])))
    if rng.random() < 0.3:
        traffic.jet(rng, raw, int(rng.integers(first - 1, last - 2)),
                    int(rng.integers(first - 1, last - 2)), int(rng.integers(2, 6)),
                    float(rng.uniform(10, 200)))
    if rng.random() < 0.03:
        raw[int(rng.integers(0, geo.ROWS)), int(rng.integers(0, geo.COLS))] = traffic.tower(0xFF,
                                                                                            0x10)
    return raw


SWEEP_ENERGY = (5, 8, 16, 28, 45, 100, 200, 320, 900, 3000)
PARTNERS = (None, (0, 1), (1, 0), (1, 1), (0, -1), (-1, 0), (-1, -1), (1, -1))


def physics_crossing(rng, number):
    raw = traffic.empty()
    occupancy = float(rng.choice([0.0, 0.01, 0.03, 0.08, 0.2, 0.5, 1.0],
                                 p=[0.1, 0.2, 0.2, 0.2, 0.15, 0.1, 0.05]))
    traffic.noise(rng, raw, occupancy, top=int(rng.choice([1, 2, 3, 5])))

    # one shower at every core position in turn
    position = number % (geo.CORE * geo.CORE)
    row, column = geo.HALO + position // geo.CORE, geo.HALO + position % geo.CORE
    traffic.shower(rng, raw, row, column, SWEEP_ENERGY[number % len(SWEEP_ENERGY)],
                   PARTNERS[(number // 7) % len(PARTNERS)])

    # core and halo edge
    if number % 3 == 0:
        edge = (geo.HALO - 1, geo.HALO, geo.ROWS - geo.HALO - 1, geo.ROWS - geo.HALO)
        along = int(rng.integers(geo.HALO - 1, geo.ROWS - geo.HALO + 1))
        across = edge[int(rng.integers(4))]
        if rng.random() < 0.5:
            row, column = across, along
        else:
            row, column = along, across
        traffic.shower(rng, raw, row, column, float(rng.uniform(10, 400)),
                       PARTNERS[int(rng.integers(len(PARTNERS)))])

    # two towers across a region boundary
    if rng.random() < 0.4:
        odd = geo.HALO + 1 + 2 * int(rng.integers(0, max(geo.CORE // 2 - 1, 1)))
        other = int(rng.integers(geo.HALO, geo.ROWS - geo.HALO))
        energy = float(rng.uniform(10, 300))
        if rng.random() < 0.5:
            traffic.put(raw, odd, other, traffic.code(energy))
            traffic.put(raw, odd + 1, other, traffic.code(energy * rng.uniform(0.2, 1.0)))
        else:
            traffic.put(raw, other, odd, traffic.code(energy))
            traffic.put(raw, other, odd + 1, traffic.code(energy * rng.uniform(0.2, 1.0)))

    # more showers, some with hadronic overlap
    first, last = geo.HALO - 2, geo.ROWS - geo.HALO + 2
    for _ in range(int(rng.poisson(2))):
        traffic.shower(rng, raw, int(rng.integers(first, last)), int(rng.integers(first, last)),
                       float(np.exp(rng.uniform(np.log(5), np.log(1500)))),
                       PARTNERS[int(rng.integers(len(PARTNERS)))],
                       had_share=float(rng.choice([0, 0, 0.02, 0.1, 0.3, 1.0, 3.0])))

    # jets
    for _ in range(int(rng.choice([0, 0, 1, 2, 3]))):
        traffic.jet(rng, raw, int(rng.integers(0, geo.ROWS - 3)),
                    int(rng.integers(0, geo.COLS - 3)), int(rng.integers(2, 7)),
                    float(rng.uniform(10, 400)))

    # saturation
    if rng.random() < 0.05:
        layer = int(rng.integers(3))
        em = 0xFF if layer in (0, 2) else int(rng.integers(0, 40))
        had = 0xFF if layer in (1, 2) else int(rng.integers(0, 10))
        raw[int(rng.integers(first, last)), int(rng.integers(first, last))] = traffic.tower(em, had)
    return raw


def spread_skews(rng):
    return rng.permutation(np.arange(geo.LINKS) % (geo.MAX_SKEW + 1))


# tests

@test
def smoke():
    case = Case("smoke", 11)
    case.start(menu_settings(case.rng))
    case.skew = case.rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    case.slot(moderate(case.rng), fc=1, comment="crossing-zero")
    for _ in range(19):
        case.slot(moderate(case.rng))
    case.finish(moderate(case.rng))
    return case


@test
def physics():
    case = Case("physics", 22)
    case.start(menu_settings(case.rng))
    case.skew = spread_skews(case.rng)
    case.notes.append("link skews " + " ".join(str(int(skew)) for skew in case.skew))
    for number in range(2000):
        case.slot(physics_crossing(case.rng, number), fc=1 if number == 0 else 0)
    case.finish(physics_crossing(case.rng, 2000))
    return case


def reconfig_groups(rng):
    """New values for one committed group per step, in turn."""

    def classes():
        values = {}
        for code in range(1, 7):
            electron = bool(rng.random() < 0.7)
            values[regs.class_cfg(code)] = int(electron) << 16 | int(rng.integers(4, 300))
        values[regs.QUIET_BOUND] = int(rng.integers(1, 12))
        return values

    def planes():
        return {regs.PLANE_CTRL: int(rng.integers(0, 64)) | int(rng.integers(1, 7)) << 16}

    def selfcheck():
        threshold = int(rng.integers(1, 7))
        return {regs.PLANE_CTRL: int(rng.integers(0, 64)) | 1 << 8 | threshold << 16}

    def selfcheck_off():
        return {regs.PLANE_CTRL: 0x3F | 1 << 16}

    def bands():
        edges = np.sort(rng.integers(4, 500, 5))
        values = {regs.band_edge(index): int(edge) for index, edge in enumerate(edges)}
        for band in range(6):
            values[regs.ratio_cut(band)] = int(rng.integers(8, 256))
        return values

    def geometry():
        groups = rng.choice(geo.GROUPS, size=int(rng.integers(3, 30)), replace=False)
        words = [0] * 5
        for group in map(int, groups):
            words[group // 32] |= 1 << (group % 32)
        return {regs.geom_mask(word): value for word, value in enumerate(words)}

    def links():
        chosen = rng.choice(geo.LINKS, size=int(rng.integers(0, 4)), replace=False)
        mask = sum(1 << int(link) for link in chosen)
        return {regs.link_mask(0): mask & 0xFFFF_FFFF, regs.link_mask(1): mask >> 32}

    def thresholds():
        return {regs.JET_SEED: int(rng.integers(0, 400)),
                regs.SUM_THRESHOLD: int(rng.integers(0, 40))}

    def rows():
        chosen = rng.choice(geo.ROWS, size=6, replace=False)
        return {regs.row_factor(int(row)): int(rng.integers(0, 1024)) << 16 | int(
            rng.integers(0, 1024)) for row in chosen}

    def columns():
        chosen = rng.choice(geo.CORE, size=6, replace=False)
        return {regs.col_factor(int(column)): int(rng.integers(0, 4096)) << 16 | int(
            rng.integers(0, 4096)) for column in chosen}

    def quiet():
        return {regs.QUIET_BOUND: int(rng.integers(1, 12))}

    return [classes, planes, selfcheck, bands, selfcheck_off, geometry, links, quiet, thresholds,
            rows, columns, quiet]


@test
def reconfig():
    case = Case("reconfig", 33)
    rng = case.rng
    case.start(menu_settings(rng))
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    groups = reconfig_groups(rng)
    blocks = case.stim.blocks
    orbit = 64

    def crossing(fc=0, comment=""):
        if len(blocks()) % orbit == 0:
            fc |= 1
        return case.slot(moderate(rng), fc=fc, comment=comment)

    def place(pending, slot, phases):
        for phase in phases:
            if pending:
                address, value = pending.pop(0)
                case.apb_write(slot, phase, address, value, err=0)

    # the crossing-zero falls on block 0 of the orbit count
    crossing(comment="crossing-zero")
    for _ in range(8):
        crossing()

    # the generator keeps its own view of the commit rule, only to place the writes
    last_resync = len(blocks()) - 8
    last_commit = None
    free_slot, free_phase = len(blocks()), 1
    for step in range(4 * len(groups)):
        values = groups[step % len(groups)]()
        pending = list(values.items())

        # shadow writes from the first cycle in which they are accepted
        while len(blocks()) <= free_slot:
            crossing()
        if free_slot == len(blocks()) - 1:
            place(pending, blocks()[free_slot], range(free_phase, 8, 2))
        while pending:
            place(pending, crossing(), (1, 3, 5))

        # commit request, then a refused write while it is pending
        slot = crossing(comment=f"step {step}: commit request")
        victim = next(iter(values))
        mask = regs.SHADOW[victim][0]
        case.apb_write(slot, 1, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
        case.apb_read(slot, 3, regs.CTRL, 1, 0)
        case.apb_write(slot, 5, victim, values[victim] ^ 0x5, err=1)
        case.apb_read(slot, 7, victim, values[victim] & mask, 0)

        # resync one to eight slots after the previous one, or late enough to commit at once
        if step % 3 == 0 and last_commit is not None:
            target = last_commit + 6 + int(rng.integers(0, 3))
        else:
            target = last_resync + int(rng.integers(1, 9))
        target = max(target, len(blocks()))
        while len(blocks()) < target:
            crossing()
        slot = crossing(fc=2, comment=f"step {step}: resync")
        resync = len(blocks()) - 1
        last_resync = resync
        deferred = last_commit is not None and resync < last_commit + 6
        commit = last_commit + 6 if deferred else resync
        last_commit = commit
        if not deferred and step % 2 == 0:
            # refused in the commit cycle
            case.apb_write(slot, 0, victim, values[victim] ^ 0xA, err=1)
            free_slot, free_phase = commit, 2
        elif not deferred:
            # completes at t(k) + 2, so it goes into the new shadow
            free_slot, free_phase = commit, 1
        else:
            if commit - resync > 2:
                while len(blocks()) < resync + 2:
                    crossing()
                crossing(fc=2, comment=f"step {step}: resync while deferred")
            free_slot, free_phase = commit, 1
        case.notes.append(f"step {step}: {len(values)} shadow writes, resync in block {resync}, "
                          f"commit in block {commit}")

    while len(blocks()) < last_commit + 8:
        crossing()
    case.finish(moderate(rng), reads=(regs.COMMIT_COUNT, regs.DEFER_COUNT, regs.REFUSED_COUNT,
                                      regs.STATUS))
    return case


@test
def link_faults():
    case = Case("link_faults", 44)
    rng = case.rng
    settings = menu_settings(rng)
    settings[regs.link_mask(1)] = 1 << (34 - 32) | 1 << (35 - 32)
    case.start(settings)
    case.skew = np.arange(geo.LINKS) % (geo.MAX_SKEW + 1)
    case.notes.append("link L has skew L mod 9")

    # orbits of 40, 31, 43 and 37 crossings, 1 mod 3 each
    zeros = (0, 40, 71, 114, 151)
    total = 190
    plan = {number: [] for number in range(total)}

    def at(number, action):
        plan[number].append(action)

    def silent(link, first, last):
        for number in range(first, last + 1):
            at(number, lambda slot, link=link: case.drop(slot, link))

    # random crc and crossing-number errors on links without a scripted fault
    scripted = {5, 12, 13, 14, 15, 16, 17, 18, 20, 30, 34, 35}
    for number in range(total):
        for link in range(geo.LINKS):
            if link in scripted:
                continue
            draw = rng.random()
            if draw < 0.02:
                at(number, lambda slot, link=link: setattr(
                    case.frame(slot, link), "crcxor", int(rng.integers(1, 0x10000))))
            elif draw < 0.04:
                at(number, lambda slot, link=link: setattr(
                    case.frame(slot, link), "bcid", case.frame(slot, link).bcid ^ 1 << int(
                        rng.integers(0, 12))))
            elif draw < 0.045:
                def both(slot, link=link):
                    frame = case.frame(slot, link)
                    frame.crcxor = 0x0100
                    frame.bcid = frame.bcid + 1
                at(number, both)

    # link 5 drops in mid-frame and comes back at skew 1, aligned again at the next zero
    at(20, lambda slot: setattr(case.frame(slot, 5), "gaps", (5, 6, 7, 8)))
    silent(5, 21, 27)
    for number in range(22, 28):
        at(number, lambda slot: slot.junk.extend([(5, 2, 0, 0x12345678), (5, 6, 1, 0x0000ABCD)]))
    at(27, lambda slot: case.skew.__setitem__(5, 1))

    # link 12 is down and its crossing-0 header comes one word early
    silent(12, 35, 35)
    silent(12, 39, 40)

    def early(slot):
        slot.frames.append(Frame(12, 8, 0, 0, 0, (0x00010001,) * 8))
    at(39, early)

    # link 13 is down and its crossing-0 frame comes nine words late
    silent(13, 38, 38)
    silent(13, 41, 41)
    at(40, lambda slot: setattr(case.frame(slot, 13), "start", case.skew[13] + 9))

    # a frame nine words late and a frame one word early on aligned links
    silent(14, 51, 51)
    at(50, lambda slot: setattr(case.frame(slot, 14), "start", case.skew[14] + 9))
    silent(15, 55, 55)
    at(56, lambda slot: setattr(case.frame(slot, 15), "start", case.skew[15] - 1))

    # link 16 loses a header, link 20 a payload word
    at(60, lambda slot: setattr(case.frame(slot, 16), "gaps", (0,)))
    at(80, lambda slot: setattr(case.frame(slot, 20), "gaps", (4,)))

    # links 17 and 18 stay down, one with a crc error and one with a wrong crossing number
    silent(17, 65, 65)
    at(71, lambda slot: setattr(case.frame(slot, 17), "crcxor", 0x8000))
    silent(18, 66, 66)
    at(71, lambda slot: setattr(case.frame(slot, 18), "bcid", 3))

    # an aligned link keeps its alignment through a crc error at a crossing-zero
    at(71, lambda slot: setattr(case.frame(slot, 19), "crcxor", 0x0001))

    # stray words before the header of a down link at a crossing-zero
    silent(20, 113, 113)
    at(114, lambda slot: slot.junk.extend([(20, 0, 0, 0xDEADBEEF), (20, 1, 0, 0x0BADF00D)]))

    # masked links ignore everything, link 34 is unmasked and link 30 masked at block 90
    silent(35, 0, total - 1)
    silent(34, 0, 84)
    for number in range(0, total, 9):
        at(number, lambda slot: slot.junk.append((35, 4, 1, 0xFFFFFFFF)))
    new_mask = {regs.link_mask(0): 1 << 30, regs.link_mask(1): 1 << (35 - 32)}

    def mask_writes(slot):
        case.apb_write(slot, 1, regs.link_mask(0), new_mask[regs.link_mask(0)], err=0)
        case.apb_write(slot, 3, regs.link_mask(1), new_mask[regs.link_mask(1)], err=0)
        case.apb_write(slot, 5, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
    at(85, mask_writes)

    for number in range(total):
        fc = (1 if number in zeros else 0) | (2 if number == 90 else 0)
        slot = case.slot(moderate(rng), fc=fc)
        for action in plan[number]:
            action(slot)
    case.finish(moderate(rng), links=range(35), reads=(regs.IRQ_STATUS, regs.COMMIT_COUNT))
    return case


def corner_settings(rng):
    values = menu_settings(rng)
    for row in range(geo.ROWS):
        values[regs.row_factor(row)] = 0x03FF_03FF
    for column in range(geo.CORE):
        cos = 2047 if column < 8 else 1536
        sin = -2048 if column < 8 else -1023
        values[regs.col_factor(column)] = (sin & 0xFFF) << 16 | (cos & 0xFFF)
    values[regs.SUM_THRESHOLD] = 20
    values[regs.JET_SEED] = 100
    values[regs.geom_mask(0)] = 0b111 << (12 * 1 + 4)
    values[regs.geom_mask(4)] = 0
    return values


def super_tower(raw, i, j, em, had=0):
    for row in (2 * i, 2 * i + 1):
        for column in (2 * j, 2 * j + 1):
            traffic.put(raw, row, column, em, had)


@test
def corners():
    case = Case("corners", 55)
    rng = case.rng
    case.start(corner_settings(rng))
    case.skew = spread_skews(rng)
    crossings = []

    def add(comment, raw, edit=None):
        crossings.append((comment, raw, edit))

    quiet = traffic.empty()

    # jets on plateaus of equal super-tower sums, found at the top-left member only
    raw = traffic.empty()
    for i, j in ((4, 4), (4, 5), (5, 4), (5, 5)):
        super_tower(raw, i, j, 20, 20)
    add("plateau of 2x2 super-towers", raw)
    raw = traffic.empty()
    for i in range(3, 6):
        for j in range(5, 8):
            super_tower(raw, i, j, 10, 30)
    add("plateau of 3x3 super-towers", raw)
    raw = traffic.empty()
    for j in range(2, 10):
        super_tower(raw, 6, j, 16, 16)
    for i in range(2, 10):
        super_tower(raw, i, 3, 16, 16)
    add("plateau rows and columns", raw)
    raw = traffic.empty()
    super_tower(raw, 3, 3, 25)
    super_tower(raw, 7, 7, 24, 1)
    super_tower(raw, 8, 8, 25)
    add("super-tower sum equal to the seed, diagonal equals", raw)
    raw = traffic.empty()
    super_tower(raw, 2, 2, 30, 30)
    super_tower(raw, 9, 9, 30, 30)
    super_tower(raw, 1, 5, 40, 40)
    super_tower(raw, 10, 6, 40, 40)
    add("jets at the core edge beside halo deposits", raw)

    # isolation rings lying in the halo
    raw = traffic.empty()
    traffic.put(raw, 4, 10, traffic.code(60))
    traffic.put(raw, 19, 19, traffic.code(120))
    traffic.put(raw, 4, 4, traffic.code(300))
    traffic.put(raw, 12, 19, traffic.code(40))
    add("core-edge showers with a quiet halo", raw)
    raw = traffic.empty()
    traffic.put(raw, 4, 10, traffic.code(60))
    traffic.put(raw, 3, 11, traffic.code(40), traffic.code(40))
    traffic.put(raw, 19, 19, traffic.code(120))
    traffic.put(raw, 20, 20, 0, traffic.code(30))
    traffic.put(raw, 4, 4, traffic.code(300))
    traffic.put(raw, 3, 3, traffic.code(2))
    traffic.put(raw, 12, 19, traffic.code(40))
    traffic.put(raw, 13, 20, 0, traffic.code(200))
    add("core-edge showers with energy in the halo ring", raw)
    raw = traffic.empty()
    traffic.put(raw, 3, 8, traffic.code(80))
    traffic.put(raw, 20, 14, traffic.code(80))
    traffic.put(raw, 9, 3, traffic.code(80))
    traffic.put(raw, 15, 20, traffic.code(80))
    traffic.put(raw, 3, 16, traffic.code(80))
    traffic.put(raw, 4, 16, traffic.code(30))
    add("showers in the halo next to the core", raw)

    # saturation and overflow
    raw = traffic.empty()
    traffic.put(raw, 10, 10, 0xFF)
    traffic.put(raw, 10, 11, traffic.code(100))
    traffic.put(raw, 14, 6, traffic.code(40), 0xFF)
    super_tower(raw, 7, 3, 0xFF, 0xFF)
    add("saturated towers", raw)
    raw = np.full((geo.ROWS, geo.COLS), traffic.tower(0xFE, 0xFE), dtype=np.uint32)
    add("sum overflow without saturation", raw)
    raw = np.full((geo.ROWS, geo.COLS), traffic.tower(0xFF, 0xFF), dtype=np.uint32)
    add("every tower saturated", raw)
    raw = np.full((geo.ROWS, geo.COLS), traffic.tower(0xE0, 0x00), dtype=np.uint32)
    raw[geo.HALO:geo.ROWS - geo.HALO, geo.HALO + 8:geo.ROWS - geo.HALO] = 0
    add("sums just inside the signed limits", raw)

    # link errors beside core showers
    raw = traffic.empty()
    traffic.put(raw, 4, 16, traffic.code(70))
    traffic.put(raw, 19, 13, traffic.code(70))
    add("core showers beside halo links 1 and 10, no error", raw)

    def halo_errors(slot):
        case.frame(slot, 1).crcxor = 0x1234
        case.frame(slot, 10).crcxor = 0x0040
    add("crc errors on halo links 1 and 10", raw.copy(), halo_errors)

    raw = traffic.empty()
    traffic.put(raw, 4, 10, traffic.code(70))
    add("shower under geometry-masked halo groups", raw)
    add("geometry-masked halo groups on a link with a crc error", raw.copy(),
        lambda slot: setattr(case.frame(slot, 1), "crcxor", 0x0002))

    # ties in the selection
    raw = traffic.empty()
    for index in range(16):
        traffic.put(raw, 4 + 4 * (index // 4), 4 + 4 * (index % 4), traffic.code(100))
    add("sixteen equal e/gamma candidates", raw)
    raw = traffic.empty()
    for index in range(12):
        super_tower(raw, 2 + 3 * (index // 4), 2 + 2 * (index % 4), 20, 20)
    add("twelve equal jets", raw)

    # sum threshold edges and rounding of negative products
    raw = traffic.empty()
    for column in range(geo.CORE):
        traffic.put(raw, 5, 4 + column, 20)
        traffic.put(raw, 7, 4 + column, 19)
        traffic.put(raw, 9 + column % 3, 4 + column, 1 + column)
    add("towers at and below the sum threshold", raw)

    case.slot(quiet, fc=1, comment="crossing-zero")
    for comment, raw, edit in crossings:
        slot = case.slot(raw, comment=comment)
        if edit:
            edit(slot)
        case.slot(quiet)
    case.finish(quiet)
    return case


@test
def wrap():
    case = Case("wrap", 66)
    rng = case.rng
    settings = menu_settings(rng)
    active = (3, 4, 5, 15, 16, 17)
    mask = sum(1 << link for link in range(geo.LINKS) if link not in active)
    settings[regs.link_mask(0)] = mask & 0xFFFF_FFFF
    settings[regs.link_mask(1)] = mask >> 32
    case.start(settings)
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    case.notes.append("links " + ", ".join(map(str, active)) + " carry frames, the others are "
                      "masked")
    rows = range(6, 12)
    columns = [column for column in range(geo.HALO, geo.COLS - geo.HALO) if column % 3 < 2]

    def sparse(number):
        raw = traffic.empty()
        if number % 37 == 0 or 4090 <= number <= 4100:
            traffic.put(raw, int(rng.choice(rows)), int(rng.choice(columns)),
                        traffic.code(float(rng.uniform(10, 500))))
        return raw

    for number in range(4100):
        case.slot(sparse(number), fc=1 if number == 0 else 0, links=active)

    # orbits of 3k + 1 crossings
    for length in (7, 10, 13, 4, 31, 1):
        case.slot(sparse(0), fc=1, links=active, comment=f"crossing-zero, orbit of {length}")
        for _ in range(length - 1):
            case.slot(sparse(1), links=active)
    case.finish(sparse(1), links=active)
    return case


@test
def reset_mid():
    case = Case("reset_mid", 77)
    rng = case.rng
    menu = menu_settings(rng)
    case.start(menu)
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    case.slot(moderate(rng), fc=1, comment="crossing-zero")
    for _ in range(29):
        case.slot(moderate(rng))

    # frames at a skew above 0 would run into the reset
    case.slot(moderate(rng), links=[link for link in ALL_LINKS if case.skew[link] == 0],
              comment="last block before reset")
    case.stim.reset(5)
    case.notes.append("reset in mid-traffic; crossings whose frame would start in or after "
                      "it have no obj line")

    # crossing-zero, APB setup phase and skew-0 link headers in the first cycle after reset
    slot = case.slot(moderate(rng), fc=1, comment="first cycle after reset")
    case.apb_read(slot, 0, regs.ID, regs.CHIP_ID, 0)
    case.apb_read(slot, 2, regs.PLANE_CTRL, regs.SHADOW[regs.PLANE_CTRL][1], 0)
    case.apb_read(slot, 4, regs.COMMIT_COUNT, 0, 0)
    case.apb_read(slot, 6, regs.STATUS, regs.STATUS_RUNNING, 0)
    for _ in range(9):
        case.slot(moderate(rng))

    # the menu comes back through a commit at a resync
    chosen = [regs.class_cfg(code) for code in range(1, 7)] + [
        regs.QUIET_BOUND, regs.PLANE_CTRL, regs.JET_SEED, regs.SUM_THRESHOLD]
    chosen += [regs.band_edge(index) for index in range(5)]
    chosen += [regs.ratio_cut(band) for band in range(6)]
    pending = [(address, menu[address]) for address in chosen]
    while pending:
        slot = case.slot(moderate(rng))
        for phase in (1, 3, 5, 7):
            if pending:
                address, value = pending.pop(0)
                case.apb_write(slot, phase, address, value, err=0)
    slot = case.slot(moderate(rng))
    case.apb_write(slot, 1, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
    case.slot(moderate(rng), fc=2, comment="resync")
    for _ in range(30):
        case.slot(moderate(rng))
    case.finish(moderate(rng), reads=(regs.COMMIT_COUNT, regs.STATUS))
    return case


UNMAPPED = (0x0030, 0x00FC, 0x011C, 0x0134, 0x013C, 0x0158, 0x015C, 0x0178, 0x017C, 0x0194,
            0x01FC, 0x0260, 0x027C, 0x02C0, 0x0FFC, 0x8100, 0xC000, 0xFFFC)


def registers():
    case = Case("regs", 88)
    rng = case.rng
    stim = case.stim
    stim.reset(8)
    queue = []

    def access(kind, address, data=None, strb=0xF, err=None):
        queue.append((kind, address, data, strb, err))

    def flush(comment=""):
        """Four accesses per slot block, at phases 0, 2, 4 and 6, while the slot waits."""
        while queue:
            slot = case.idle_slot(comment=comment)
            for phase in (0, 2, 4, 6):
                if not queue:
                    break
                kind, address, data, strb, err = queue.pop(0)
                if kind == "write":
                    case.apb_write(slot, phase, address, data, strb, err)
                else:
                    case.apb_read(slot, phase, address, data, err)

    # reset values
    for address, value in regs.CONTROL_RESET.items():
        stim.read(address, value, 0)
    for address, (_, value) in regs.SHADOW.items():
        stim.read(address, value, 0)
    for address in UNMAPPED:
        stim.read(address, 0, 1)

    # every writable register, all ones, a pattern, zero
    writable = [regs.IRQ_ENABLE, regs.SCRATCH] + list(regs.SHADOW)
    for address in writable:
        mask = regs.SHADOW[address][0] if address in regs.SHADOW else regs.CONTROL_MASK[address]
        for value in (0xFFFF_FFFF, 0x5A5A_A5A5, 0x0000_0000):
            access("write", address, value, 0xF, 0)
            access("read", address, value & mask, err=0)
    flush(comment="register access")
    for address, (_, value) in regs.SHADOW.items():
        access("write", address, value, 0xF, 0)
    flush(comment="shadow back to reset values")

    # byte strobes
    for address in (regs.SCRATCH, regs.row_factor(7), regs.class_cfg(3), regs.col_factor(5),
                    regs.link_mask(0)):
        mask = regs.SHADOW[address][0] if address in regs.SHADOW else regs.CONTROL_MASK[address]
        value = 0
        access("write", address, 0, 0xF, 0)
        for strobe in (0x1, 0x2, 0x4, 0x8, 0x0, 0x6, 0x9):
            data = int(rng.integers(0, 1 << 32))
            value = regs.merge(value, data, strobe, mask)
            access("write", address, data, strobe, 0)
            access("read", address, value, err=0)
    flush(comment="byte strobes")

    # read-only and unmapped writes, two low address bits ignored
    access("write", regs.SCRATCH, 0x1234_5678, 0xF, 0)
    for address in regs.READ_ONLY:
        access("write", address, 0xFFFF_FFFF, 0xF, 1)
        access("read", address, regs.CONTROL_RESET[address], err=0)
    for address in UNMAPPED:
        access("write", address, 0xFFFF_FFFF, 0xF, 1)
    access("read", regs.SCRATCH, 0x1234_5678, err=0)
    access("write", regs.SCRATCH + 2, 0xCAFE_F00D, 0xF, 0)
    access("read", regs.SCRATCH + 1, 0xCAFE_F00D, err=0)
    access("read", regs.ID + 3, regs.CHIP_ID, err=0)
    flush(comment="read-only and unmapped writes")

    # control bits need byte 0, and a restart while waiting is ignored
    access("write", regs.CTRL, 0xFFFF_FF00, 0xE, 0)
    access("read", regs.CTRL, 0, err=0)
    access("write", regs.CTRL, regs.CTRL_RESTART, 0xF, 0)
    access("read", regs.STATUS, regs.STATUS_WAITING, err=0)
    flush(comment="control strobes, restart while waiting")

    # a commit request while waiting commits at once
    access("write", regs.QUIET_BOUND, 7, 0xF, 0)
    access("write", regs.CTRL, regs.CTRL_COMMIT_REQUEST, 0xF, 0)
    access("read", regs.CTRL, 0, err=0)
    access("read", regs.QUIET_BOUND, 7, err=0)
    flush(comment="commit while waiting")
    access("read", regs.COMMIT_COUNT)
    access("read", regs.STATUS, regs.STATUS_WAITING, err=0)
    access("read", regs.IRQ_STATUS)
    flush()

    # the slot runs from here, with no link frames
    slot = case.slot(fc=1, comment="crossing-zero")
    case.apb_read(slot, 2, regs.BCID, 0, 0)
    case.apb_read(slot, 4, regs.SLOT_INDEX, 0, 0)
    case.apb_read(slot, 6, regs.STATUS, regs.STATUS_RUNNING, 0)
    for _ in range(4):
        case.slot()
    slot = case.slot(comment="pending commit refuses shadow writes")
    case.apb_read(slot, 1, regs.BCID, 5, 0)
    case.apb_write(slot, 3, regs.QUIET_BOUND, 9, err=0)
    case.apb_write(slot, 5, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
    case.apb_read(slot, 7, regs.CTRL, 1, 0)
    slot = case.slot()
    case.apb_read(slot, 1, regs.STATUS, regs.STATUS_RUNNING | regs.STATUS_COMMIT_PENDING, 0)
    case.apb_write(slot, 3, regs.QUIET_BOUND, 10, err=1)
    case.apb_write(slot, 5, regs.JET_SEED, 77, 0x1, err=1)
    case.apb_read(slot, 7, regs.QUIET_BOUND, 9, 0)
    slot = case.slot()
    case.apb_read(slot, 1, regs.REFUSED_COUNT, 2, 0)
    case.apb_read(slot, 3, regs.JET_SEED, regs.SHADOW[regs.JET_SEED][1], 0)
    case.apb_read(slot, 5, regs.SLOT_INDEX, 7, 0)

    # resync: CTRL reads 0 from t(k) + 2
    slot = case.slot(fc=2, comment="resync commits")
    case.apb_read(slot, 1, regs.CTRL, 0, 0)
    slot = case.slot()
    case.apb_read(slot, 2, regs.STATUS, regs.STATUS_RUNNING | regs.STATUS_EPOCH, 0)
    case.apb_write(slot, 4, regs.QUIET_BOUND, 11, err=0)
    case.apb_write(slot, 6, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)

    # a resync two slots after the commit is deferred to six slots after it
    slot = case.slot(fc=2, comment="resync deferred")
    case.apb_read(slot, 4, regs.STATUS, regs.STATUS_RUNNING | regs.STATUS_COMMIT_PENDING
                  | regs.STATUS_COMMIT_DEFERRED | regs.STATUS_EPOCH, 0)
    case.apb_read(slot, 6, regs.DEFER_COUNT, 1, 0)
    case.slot(fc=2, comment="resync while deferred")
    case.slot()
    case.slot()
    slot = case.slot(comment="deferred commit, a write completing at t(k) + 1 is refused")
    case.apb_write(slot, 0, regs.QUIET_BOUND, 12, err=1)
    case.apb_read(slot, 2, regs.CTRL, 0, 0)
    case.apb_write(slot, 4, regs.QUIET_BOUND, 12, err=0)
    slot = case.slot()
    case.apb_read(slot, 2, regs.STATUS, regs.STATUS_RUNNING, 0)
    case.apb_read(slot, 4, regs.DEFER_COUNT, 1, 0)
    case.apb_read(slot, 6, regs.QUIET_BOUND, 12, 0)

    # a resync with no request, and a request written in the cycle of the resync sample
    for _ in range(6):
        case.slot()
    case.slot(fc=2, comment="resync without a request")
    slot = case.slot()
    case.apb_read(slot, 2, regs.STATUS, regs.STATUS_RUNNING, 0)
    case.apb_write(slot, 8, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
    slot = case.slot(fc=2, comment="request written in the resync cycle")
    case.apb_read(slot, 2, regs.CTRL, 1, 0)
    case.apb_read(slot, 5, regs.STATUS, regs.STATUS_RUNNING | regs.STATUS_COMMIT_PENDING, 0)
    case.slot()
    slot = case.slot(fc=2, comment="resync commits, CTRL still reads 1 at t(k) + 1")
    case.apb_read(slot, 0, regs.CTRL, 1, 0)
    slot = case.slot()
    case.apb_read(slot, 2, regs.STATUS, regs.STATUS_RUNNING | regs.STATUS_EPOCH, 0)

    # crossing-zeros off phase 0 are ignored and counted
    slot = case.slot(comment="off-phase crossing-zeros")
    slot.fcat.extend([(3, 1), (7, 0xF)])
    slot = case.slot()
    case.apb_read(slot, 2, regs.CZ_IGNORED_COUNT, 2, 0)
    case.apb_read(slot, 4, regs.BCID, None, 0)

    # interrupt status, enable and counter clearing
    slot = case.slot()
    case.apb_read(slot, 0, regs.IRQ_STATUS, regs.IRQ_COMMIT_DONE | regs.IRQ_CZ_IGNORED, 0)
    case.apb_write(slot, 2, regs.IRQ_STATUS, regs.IRQ_COMMIT_DONE, 0xE, err=0)
    case.apb_read(slot, 4, regs.IRQ_STATUS, regs.IRQ_COMMIT_DONE | regs.IRQ_CZ_IGNORED, 0)
    case.apb_write(slot, 6, regs.IRQ_STATUS, regs.IRQ_COMMIT_DONE, 0x1, err=0)
    slot = case.slot()
    case.apb_read(slot, 0, regs.IRQ_STATUS, regs.IRQ_CZ_IGNORED, 0)
    case.apb_write(slot, 2, regs.IRQ_STATUS, 0xFF, err=0)
    case.apb_read(slot, 4, regs.IRQ_STATUS, 0, 0)
    case.apb_write(slot, 6, regs.IRQ_ENABLE, 0xA5, err=0)
    for address in regs.COUNTERS:
        slot = case.slot()
        case.apb_read(slot, 0, address, None, 0)
        case.apb_write(slot, 2, address, 0, 0x1, err=0)
        case.apb_read(slot, 4, address, 0, 0)
    slot = case.slot()
    case.apb_read(slot, 0, regs.IRQ_ENABLE, 0xA5, 0)
    case.finish(reads=(regs.STATUS, regs.COMMIT_COUNT, regs.CTRL))
    return case


TESTS["regs"] = registers


@test
def restart():
    case = Case("restart", 99)
    rng = case.rng
    case.start(menu_settings(rng))
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    case.slot(moderate(rng), fc=1, comment="crossing-zero")
    for _ in range(21):
        case.slot(moderate(rng))

    # a commit is requested before the restart and made by a resync while draining
    slot = case.slot(moderate(rng))
    case.apb_write(slot, 1, regs.JET_SEED, 70, err=0)
    case.apb_write(slot, 3, regs.class_cfg(2), 1 << 16 | 20, err=0)
    case.apb_write(slot, 5, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
    for _ in range(2):
        case.slot(moderate(rng))
    slot = case.slot(moderate(rng), comment="restart")
    case.apb_write(slot, 3, regs.CTRL, regs.CTRL_RESTART, err=0)

    case.idle_slot(fc=1, comment="drain 1, crossing-zero loses to the restart")
    case.idle_slot(fc=2, comment="drain 2, resync commits")
    slot = case.idle_slot(fc=1, comment="drain 3, crossing-zero ignored")
    case.apb_write(slot, 4, regs.CTRL, regs.CTRL_RESTART, err=0)
    slot = case.idle_slot(comment="drain 4, off-phase crossing-zero")
    slot.fcat.append((5, 1))
    case.apb_read(slot, 2, regs.STATUS, regs.STATUS_RUNNING | regs.STATUS_DRAINING
                  | regs.STATUS_EPOCH, 0)
    case.idle_slot(comment="drain 5")
    case.idle_slot(comment="drain 6")

    # frames and restart requests are ignored while stopped
    slot = case.idle_slot(comment="waiting")
    case.apb_read(slot, 2, regs.STATUS, regs.STATUS_WAITING | regs.STATUS_EPOCH, 0)
    case.apb_write(slot, 4, regs.CTRL, regs.CTRL_RESTART, err=0)
    case.apb_read(slot, 6, regs.CZ_IGNORED_COUNT, 3, 0)
    case.frames(slot, moderate(rng), bcid=0)
    slot = case.idle_slot(comment="waiting")
    case.frames(slot, moderate(rng), links=range(0, 12), bcid=1)
    case.idle_slot(comment="waiting")

    # new crossing-zero, some links come back at other skews
    for link in range(0, geo.LINKS, 4):
        case.skew[link] = (case.skew[link] + 3) % (geo.MAX_SKEW + 1)
    slot = case.slot(moderate(rng), fc=1, comment="crossing-zero after the restart")
    case.apb_read(slot, 2, regs.SLOT_INDEX, 26 + 6, 0)
    case.apb_read(slot, 4, regs.BCID, 0, 0)
    case.apb_read(slot, 6, regs.STATUS, regs.STATUS_RUNNING | regs.STATUS_EPOCH, 0)
    for _ in range(25):
        case.slot(moderate(rng))
    case.finish(moderate(rng), reads=(regs.CZ_IGNORED_COUNT, regs.COMMIT_COUNT, regs.STATUS))
    return case


@test
def restart_edges():
    case = Case("restart_edges", 101)
    rng = case.rng
    case.start(menu_settings(rng))
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)

    def run(count, first_comment):
        slot = case.slot(moderate(rng), fc=1, comment=first_comment)
        for _ in range(count - 1):
            slot = case.slot(moderate(rng))
        return slot

    def drain(first_fc=0, comment="drain"):
        slots = [case.idle_slot(fc=first_fc, comment=f"{comment} 1")]
        for number in range(2, 7):
            slots.append(case.idle_slot(comment=f"{comment} {number}"))
        return slots

    # a restart completing at phase 0 drains that slot, and a crossing-zero at the stop is
    # ignored and counted
    slot = run(12, "crossing-zero")
    case.apb_read(slot, 2, regs.IRQ_STATUS)
    case.apb_write(slot, 4, regs.IRQ_STATUS, 0xFF, err=0)
    case.apb_write(slot, 8, regs.CTRL, regs.CTRL_RESTART, err=0)
    slots = drain(comment="restart at phase 0, drain")
    case.apb_read(slots[0], 2, regs.STATUS, regs.STATUS_RUNNING | regs.STATUS_DRAINING, 0)
    case.apb_read(slots[5], 6, regs.CZ_IGNORED_COUNT, 0, 0)
    slot = case.idle_slot(fc=1, comment="stop, crossing-zero ignored")
    case.frames(slot, moderate(rng), bcid=0)
    case.apb_read(slot, 2, regs.STATUS, regs.STATUS_WAITING, 0)
    case.apb_read(slot, 6, regs.CZ_IGNORED_COUNT, 1, 0)
    slot = case.idle_slot(comment="waiting")
    case.frames(slot, moderate(rng), bcid=1)
    case.apb_read(slot, 2, regs.IRQ_STATUS, regs.IRQ_CZ_IGNORED, 0)
    case.apb_write(slot, 4, regs.IRQ_STATUS, 0xFF, err=0)

    # a restart completing in the cycle of the crossing-zero that starts the slot is ignored,
    # and the slot index goes on from the slot of the stop
    slot = case.idle_slot(comment="waiting")
    case.apb_write(slot, 8, regs.CTRL, regs.CTRL_RESTART, err=0)
    for link in range(0, geo.LINKS, 2):
        case.skew[link] = (case.skew[link] + 5) % (geo.MAX_SKEW + 1)
    slot = case.slot(moderate(rng), fc=1, comment="crossing-zero with a restart")
    case.apb_read(slot, 2, regs.SLOT_INDEX, 12 + 6, 0)
    case.apb_read(slot, 6, regs.STATUS, regs.STATUS_RUNNING, 0)
    for _ in range(11):
        slot = case.slot(moderate(rng))
    case.apb_read(slot, 2, regs.STATUS, regs.STATUS_RUNNING, 0)

    # a restart completing at phase 0 wins over a crossing-zero in that cycle
    case.apb_write(slot, 8, regs.CTRL, regs.CTRL_RESTART, err=0)
    drain(first_fc=1, comment="restart with a crossing-zero, drain")
    slot = case.idle_slot(comment="stop")
    case.apb_read(slot, 2, regs.STATUS, regs.STATUS_WAITING, 0)
    case.apb_read(slot, 6, regs.CZ_IGNORED_COUNT, 2, 0)

    # a restart completing at phase 8 drains from the next slot, and the stopped slot is
    # followed by blocking accesses
    slot = run(10, "crossing-zero")
    case.apb_write(slot, 7, regs.CTRL, regs.CTRL_RESTART, err=0)
    slots = drain(comment="restart at phase 8, drain")
    case.apb_read(slots[0], 2, regs.STATUS, regs.STATUS_RUNNING | regs.STATUS_DRAINING, 0)
    case.stim.idle(6)
    case.stim.read(regs.STATUS, regs.STATUS_WAITING, 0)
    case.stim.write(regs.SCRATCH, 0x5EED_0001)
    case.stim.read(regs.SCRATCH, 0x5EED_0001, 0)
    case.stim.read(regs.CZ_IGNORED_COUNT, 2, 0)
    case.stim.idle(70)
    case.stim.read(regs.STATUS, regs.STATUS_WAITING, 0)

    run(8, "crossing-zero after blocking accesses")
    case.finish(moderate(rng), reads=(regs.CZ_IGNORED_COUNT, regs.STATUS))
    return case


TESTS.update(READOUT_TESTS)
TESTS.update(MONITOR_TESTS)
TESTS.update(TRIGGER_TESTS)
TESTS.update(power_tests(menu_settings))
TESTS.update(SOAK_TESTS)
TESTS.update(SPARSE_TESTS)
TESTS.update(CYCLE_TESTS)
TESTS.update(META_TESTS)
TESTS.update(WAITS_TESTS)
TESTS.update(RESTART_TESTS)
TESTS.update(ALIGN_TESTS)
TESTS.update(RETUNE_TESTS)
TESTS.update(HOT_TESTS)
TESTS.update(PILEUP_PHYSICS_TESTS)
TESTS.update(PILEUP_TESTS)
TESTS.update(PILEUP_RETUNE_TESTS)


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m ilmodel.gen",
                                     description="Write stim.txt and expect.txt of a top-level "
                                     "test case.")
    source = parser.add_mutually_exclusive_group(required=True)
    source.add_argument("--test", choices=sorted(TESTS))
    source.add_argument("--stim", help="a hand-written stim.txt; expectations written as ? "
                        "are filled in")
    parser.add_argument("--out", required=True, help="folder for stim.txt and expect.txt")
    parser.add_argument("--geometry", choices=sorted(geo.GEOMETRIES), default=geo.FULL.name,
                        help="build of il_l1calo (default: full)")
    args = parser.parse_args(argv)
    geo.use(args.geometry)

    begin = time.monotonic()
    try:
        if args.test:
            case = TESTS[args.test]()
            case.write(args.out)
            name, crossings, blocks = args.test, len(case.model.crossings), len(case.stim.blocks())
        else:
            stimulus = parse(Path(args.stim).read_text())
            model = Model(stimulus).run()
            folder = Path(args.out)
            folder.mkdir(parents=True, exist_ok=True)
            (folder / "stim.txt").write_text(stimulus.render())
            (folder / "expect.txt").write_text("\n".join(model.obj_lines()) + "\n")
            name, crossings, blocks = args.stim, len(model.crossings), len(stimulus.blocks())
    except Exception as error:
        if type(error).__name__ not in ("StimulusError", "ModelError"):
            raise
        print(f"error: {error}", file=sys.stderr)
        return 1
    print(f"{name}: {crossings} crossings in {blocks} slot blocks, "
          f"{time.monotonic() - begin:.1f} s")
    return 0


if __name__ == "__main__":
    sys.exit(main())
