import numpy as np

from . import geometry as geo
from . import monitor as mon
from . import physics
from . import regs
from . import traffic
from .chip import ModelError
from .gen_monitor import committed, done, helpers, new_case, rates, read_all, stop

RETUNE_TESTS = {}

CROSSING_ZERO = 1
RESYNC = 2
SELFCHECK = 1 << 8
ENABLE_MASK = 0x3F

# crossings on each side of a flip whose e/γ result must differ under the menu across it:
# the last six of the old menu and the first six of the new one, or up to the middle where
# two flips are closer
SPAN = 6
TRIES = 2000

# (group, deferred): a deferred retune is written right after the previous commit, so its
# resync comes too soon and the commit follows six slots after that one
PLAN = (("class thresholds", False), ("plane enables", True), ("band edges", False),
        ("self-check on", True), ("ratio cuts", False), ("self-check off", True),
        ("quiet bound", False), ("class modes", True), ("geometry mask", False),
        ("em factors", False))


def test(function):
    RETUNE_TESTS[function.__name__] = function
    return function


def retune_values(rng, group, menu):
    """Shadow writes of one retune of the e/γ menu, each of them a change."""
    values = {}
    if group == "class thresholds":
        for code in range(1, 7):
            address = regs.class_cfg(code)
            old = menu[address] & 0xFFF
            new = int(np.clip(round(old * rng.uniform(0.5, 1.6)), 2, 600))
            if new != old:
                values[address] = menu[address] & ~0xFFF | new
    elif group == "class modes":
        for code in rng.choice(np.arange(1, 7), size=2, replace=False):
            address = regs.class_cfg(int(code))
            values[address] = menu[address] ^ 1 << 16
    elif group == "quiet bound":
        old = menu[regs.QUIET_BOUND]
        values[regs.QUIET_BOUND] = int(rng.choice([bound for bound in range(2, 40)
                                                   if bound != old]))
    elif group == "band edges":
        edges = np.sort(rng.choice(np.arange(4, 400), size=5, replace=False))
        values = {regs.band_edge(index): int(edge) for index, edge in enumerate(edges)}
    elif group == "ratio cuts":
        values = {regs.ratio_cut(band): int(rng.integers(8, 256)) for band in range(6)}
    elif group == "plane enables":
        old = menu[regs.PLANE_CTRL]
        enable = old & ENABLE_MASK
        while enable == old & ENABLE_MASK:
            enable = int(rng.integers(1, 1 << geo.PLANES))
        values[regs.PLANE_CTRL] = old & ~(ENABLE_MASK | SELFCHECK) | enable
    elif group == "self-check on":
        old = menu[regs.PLANE_CTRL]
        threshold = int(rng.integers(1, 7))
        values[regs.PLANE_CTRL] = old & ENABLE_MASK | SELFCHECK | threshold << 16
    elif group == "self-check off":
        enable = int(rng.integers(1, 1 << geo.PLANES))
        values[regs.PLANE_CTRL] = enable | int(rng.integers(1, 7)) << 16
    elif group == "geometry mask":
        groups = rng.choice(geo.GROUPS, size=int(rng.integers(1, min(6, geo.GROUPS // 4) + 1)),
                            replace=False)
        words = {}
        for group_index in map(int, groups):
            address = regs.geom_mask(group_index // 32)
            words[address] = words.get(address, menu[address]) ^ 1 << group_index % 32
        values = {address: value for address, value in words.items() if value != menu[address]}
    elif group == "em factors":
        core = np.arange(geo.HALO, geo.ROWS - geo.HALO)
        for row in rng.choice(core, size=min(4, geo.CORE), replace=False):
            address = regs.row_factor(int(row))
            em = menu[address] & 0x3FF
            new = int(np.clip(em + rng.choice([-1, 1]) * rng.integers(80, 300), 200, 1023))
            values[address] = menu[address] & ~0x3FF | new
    else:
        raise ModelError(f"unknown retune group {group}")
    return values


def eg_payload(raw, settings):
    payload = physics.process(raw, np.zeros(geo.LINKS, dtype=np.int64), settings).payload
    return payload[:12] + payload[25:]


def targets(menus):
    """EM energies at which the menus can decide differently, with the ratio cut of each."""
    found = []
    for settings in menus:
        for edge in [*settings.class_threshold, *settings.band_edge, settings.quiet_bound]:
            band = int((settings.band_edge <= edge).sum())
            found.append((max(int(edge), 2), int(settings.ratio_cut[band])))
    return found


def eg_traffic(rng, menus):
    """Showers in the core near the class thresholds, band edges and ratio cuts of the menus,
    some with a partner, on sparse noise."""
    raw = traffic.noise(rng, traffic.empty(), float(rng.choice([0.0, 0.05])), top=1)
    first, last = geo.HALO, geo.ROWS - geo.HALO
    partners = (None, None, (0, 1), (1, 0), (1, 1), (0, -1))
    choices = targets(menus)
    for _ in range(int(rng.integers(1, 4))):
        energy, cut = choices[int(rng.integers(len(choices)))]
        energy *= float(rng.uniform(0.8, 1.25))
        share = cut / 256 * float(rng.uniform(0.6, 1.5)) if rng.random() < 0.6 else 0.0
        traffic.shower(rng, raw, int(rng.integers(first, last)), int(rng.integers(first, last)),
                       energy, partners[int(rng.integers(len(partners)))], had_share=share)
    return raw


def sensitive(rng, own, other):
    """A crossing whose e/γ objects or region codes differ under the two settings."""
    for _ in range(TRIES):
        raw = eg_traffic(rng, (own, other))
        if eg_payload(raw, own) != eg_payload(raw, other):
            return raw
    raise ModelError(f"no crossing in {TRIES} tries tells settings {own.ident} from "
                     f"{other.ident}")


def telling(rng, old, new, samples=300, share=0.02):
    """Whether enough crossings of eg_traffic tell the two menus apart, and the new menu still
    finds candidates in them."""
    before, after = committed(old), committed(new)
    hits = found = 0
    for _ in range(samples):
        raw = eg_traffic(rng, (before, after))
        payload = eg_payload(raw, after)
        hits += payload != eg_payload(raw, before)
        found += any(word >> 31 for word in payload[:12])
    return hits >= share * samples and found >= share * samples


def draw_retune(rng, group, menu):
    """A retune of the group that keeps the menu finding candidates that tell it apart."""
    for _ in range(50):
        values = retune_values(rng, group, menu)
        if values and telling(rng, menu, {**menu, **values}):
            return values
    raise ModelError(f"no retune of {group} changes what eg_traffic gives")


@test
def eg_retune():
    gen = helpers()
    case = new_case("eg_retune", 141)
    rng = case.rng
    menu = gen.menu_settings(rng)
    case.start(menu)
    case.skew = gen.spread_skews(rng)
    menus = [{**regs.shadow_reset(), **menu}]

    # placement: the accesses of each block, the resyncs and the first crossing of each menu
    accesses = {}
    fast = {0: CROSSING_ZERO}
    first_of = [0]
    commit = None
    for _ in range(2):
        for group, deferred in PLAN:
            values = draw_retune(rng, group, menus[-1])
            pending = list(values.items())
            deferred = deferred and commit is not None
            if deferred:
                if len(pending) > 4:
                    raise ModelError(f"a deferred retune of {group} takes {len(pending)} writes")
                start = commit + 1
            else:
                start = commit + 8 if commit is not None else 4
            block = start
            while pending:
                for phase in (1, 3, 5, 7):
                    if pending:
                        address, value = pending.pop(0)
                        accesses.setdefault(block, []).append(("write", phase, address, value, 0))
                block += 1
            victim = next(iter(values))
            accesses.setdefault(block, []).extend([
                ("write", 1, regs.CTRL, regs.CTRL_COMMIT_REQUEST, 0),
                ("read", 3, regs.CTRL, 1, 0),
                ("write", 5, victim, values[victim] ^ 0x3, 1),
                ("read", 7, victim, regs.readback(victim, values[victim]), 0)])
            if deferred:
                resync = block + 1
                fast[resync] = RESYNC
                fast[resync + 1] = RESYNC
                commit = commit + 6
                if resync >= commit:
                    raise ModelError(f"the resync of block {resync} for {group} is not deferred")
            else:
                resync = block + 1 + int(rng.integers(0, 3))
                fast[resync] = RESYNC
                commit = resync
            accesses.setdefault(resync + 1, []).append(("read", 4, regs.STATUS, None, 0))
            menus.append({**menus[-1], **values})
            first_of.append(commit + 1)
            case.notes.append(f"menu {len(menus) - 1}: {group}, {len(values)} shadow writes, "
                              f"resync in block {resync}, first crossing {commit + 1}"
                              + (", deferred" if deferred else ""))
    total = first_of[-1] + SPAN + 4

    # traffic: every crossing near a flip tells its menu from the one across the flip
    settings = [committed(values) for values in menus]
    menu_of = [sum(1 for first in first_of[1:] if first <= number) for number in range(total)]
    polls = [mon.eg_rate(plane) for plane in range(1, geo.PLANES + 1)]
    position = 0
    for number in range(total):
        own = menu_of[number]
        distance, index = min((number - first if number >= first else first - 1 - number, index)
                              for index, first in enumerate(first_of[1:], 1))
        other = index - 1 if own == index else index
        raw = (sensitive(rng, settings[own], settings[other]) if distance < SPAN
               else gen.moderate(rng))
        slot = case.slot(raw, fc=fast.get(number, 0),
                         comment="crossing-zero" if number == 0 else "")
        for kind, phase, address, value, err in accesses.get(number, ()):
            if kind == "write":
                case.apb_write(slot, phase, address, value, err=err)
            else:
                case.apb_read(slot, phase, address, value, err)
        if number not in accesses and number - 1 not in accesses and number % 2:
            case.apb_read(slot, 0, polls[position % len(polls)])
            position += 1
    stop(case, gen.moderate(rng))
    read_all(case, rates() + [mon.SELFCHECK_STATUS, mon.SELFCHECK_COUNT])
    read_all(case, [regs.COMMIT_COUNT, regs.DEFER_COUNT, regs.REFUSED_COUNT, regs.STATUS])
    case.stim.end(24)
    done(case)

    # each menu starts at its planned crossing
    crossings = case.model.crossings[:total]
    for number, crossing in enumerate(crossings):
        if crossing.settings is not settings[menu_of[number]]:
            raise ModelError(f"eg_retune: crossing {number} runs under settings "
                             f"{crossing.settings.ident}, the case means menu {menu_of[number]}")
    return case
