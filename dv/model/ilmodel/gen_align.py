from . import geometry as geo
from . import monitor as mon
from . import regs
from .chip import ModelError
from .crc import crc16_words
from .gen_monitor import done, helpers, link_registers, new_case, read_all, stop

ALIGN_TESTS = {}

CROSSING_ZERO = 1
ORBIT = 20
RUN = 4 * ORBIT
GOOD, BCID, DOWN = geo.STATUS_GOOD, geo.STATUS_BCID, geo.STATUS_DOWN

# role: (skew before, skew after, what happens)
ROLES = {
    "stray header": (5, 5, "down from 10, a header word at phase 2 of the crossing-zero 20 "
                     "comes before the frame at skew 5, aligned at 40"),
    "stray header before": (4, 4, "down from 10, a header word at phase 3 of the crossing-zero "
                            "20 comes right before the frame at skew 4, aligned at 40"),
    "gap": (7, 7, "down from 10, its crossing-zero 20 frame lacks payload word 4, aligned at 40"),
    "later": (2, 6, "aligned, its frames move from skew 2 to 6 at the crossing-zero 40, down "
              "until it aligns at 60"),
    "earlier": (6, 1, "aligned, silent in crossing 39, its frames come at skew 1 from the "
                "crossing-zero 40 and align there"),
    "missed zero": (3, 3, "aligned, its front end misses the crossing-zero 20 and sends the "
                    "old count until crossing 30"),
    "payload header": (2, 2, "aligned, payload word 4 of crossing 50 carries link_sof, down "
                       "until it aligns at 60"),
}

# status each role must have, crossing by crossing, where it differs from good
EXPECTED = {
    "stray header": dict.fromkeys(range(10, 40), DOWN),
    "stray header before": dict.fromkeys(range(10, 40), DOWN),
    "gap": dict.fromkeys(range(10, 40), DOWN),
    "later": dict.fromkeys(range(40, 60), DOWN),
    "earlier": {39: DOWN},
    "missed zero": dict.fromkeys(range(20, 30), BCID),
    "payload header": dict.fromkeys(range(50, 60), DOWN),
}


def test(function):
    ALIGN_TESTS[function.__name__] = function
    return function


def role_links(rng):
    chosen = rng.choice(geo.LINKS, size=len(ROLES), replace=False)
    return dict(zip(ROLES, (int(link) for link in chosen)))


def check_intent(case, links, roles):
    """Every role link has the status of EXPECTED in every crossing of the run, and the skew
    of its frames once it is good."""
    crossings = case.model.crossings[:RUN]
    if len(case.model.crossings) != RUN + 1:
        raise ModelError(f"{case.name}: {len(case.model.crossings)} crossings, {RUN + 1} planned")
    for role, link in links.items():
        skews = ROLES[role][:2]
        for number, crossing in enumerate(crossings):
            wanted = EXPECTED[role].get(number, GOOD) if role in roles else GOOD
            seen = int(crossing.status[link])
            if seen != wanted:
                raise ModelError(f"{case.name}: link {link} ({role}) has status {seen} in "
                                 f"crossing {number}, the case means {wanted}")
            moved = number >= 40 and role in ("later", "earlier") and role in roles
            if seen != DOWN and int(crossing.skew[link]) != skews[1 if moved else 0]:
                raise ModelError(f"{case.name}: link {link} ({role}) has skew "
                                 f"{int(crossing.skew[link])} in crossing {number}")


def realign_case(name, seed, roles):
    """The run of link_realign with the faults of the given roles. The links of the other
    roles keep their first skew and send every frame intact."""
    gen = helpers()
    case = new_case(name, seed)
    rng = case.rng
    case.start(gen.menu_settings(rng))
    case.stim.write(regs.IRQ_ENABLE, regs.IRQ_LINK_ERROR)
    links = role_links(rng)
    case.skew = rng.integers(0, geo.MAX_SKEW + 1, geo.LINKS)
    for role, link in links.items():
        case.skew[link] = ROLES[role][0]
        if role in roles:
            case.notes.append(f"link {link} ({role}): {ROLES[role][2]}")
    watched = list(links.values())
    polls = [mon.link_status(link) for link in watched]
    polls += [mon.link_down_count(link) for link in watched]

    def faulty(role):
        return links[role] if role in roles else None

    # down links for the crossing-zero at 20
    def silent(number):
        quiet = []
        if 10 <= number < 20:
            quiet += [faulty("stray header"), faulty("stray header before"), faulty("gap")]
        if number == 39:
            quiet.append(faulty("earlier"))
        return quiet

    carried = []
    for number in range(RUN):
        if number == 40:
            for role in ("later", "earlier"):
                if role in roles:
                    case.skew[links[role]] = ROLES[role][1]
        sending = [link for link in range(geo.LINKS) if link not in silent(number)]
        slot = case.slot(gen.moderate(rng), fc=CROSSING_ZERO if number % ORBIT == 0 else 0,
                         links=sending, comment="crossing-zero" if number % ORBIT == 0 else "")

        # the first header of the slot decides, so the frames after these stay unaligned
        if number == 20:
            if "stray header" in roles:
                slot.junk.append((links["stray header"], 2, 1, 0x0000_0000))
            if "stray header before" in roles:
                slot.junk.append((links["stray header before"], 3, 1, 0x0000_1D0F))
            if "gap" in roles:
                case.frame(slot, links["gap"]).gaps = (4,)

        # the front end keeps counting from before the crossing-zero
        if 20 <= number < 30 and "missed zero" in roles:
            frame = case.frame(slot, links["missed zero"])
            frame.bcid = number

        # link_sof in a payload cycle breaks the frame. The frame is sent as stray words,
        # because a frame line cannot raise link_sof on a payload word.
        slot.junk.extend(carried)
        carried = []
        if number == 50 and "payload header" in roles:
            link = links["payload header"]
            frame = case.frame(slot, link)
            case.drop(slot, link)
            header = frame.bcid << 20 | frame.status << 16 | crc16_words(frame.words)
            for index, word in enumerate((header, *frame.words)):
                phase = frame.start + index
                entry = (link, phase % geo.PHASES, int(index in (0, 4)), int(word))
                (slot.junk if phase < geo.PHASES else carried).append(entry)

        if number in (35, 75):
            case.apb_read(slot, 4, regs.IRQ_STATUS)
        elif number == 36:
            case.apb_write(slot, 4, regs.IRQ_STATUS, regs.IRQ_LINK_ERROR, err=0)
        elif number % 2 == 1:
            case.apb_read(slot, 0, polls[number // 2 % len(polls)])
    stop(case, gen.moderate(rng))
    for link in watched:
        read_all(case, link_registers(link))
    read_all(case, [regs.IRQ_STATUS])
    case.stim.end(24)
    done(case)
    check_intent(case, links, roles)
    return case


@test
def link_realign():
    return realign_case("link_realign", 131, tuple(ROLES))
