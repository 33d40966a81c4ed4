from dataclasses import dataclass, field

DONT_CARE = "x"


class StimulusError(Exception):
    pass


@dataclass
class Frame:
    link: int
    start: int
    bcid: int
    status: int
    crcxor: int
    words: tuple
    gaps: tuple = ()


@dataclass
class Apb:
    """An APB access. For reads, data and err None mean that the model supplies them."""
    write: bool
    addr: int
    data: object = None
    strb: int = 0xF
    err: object = None
    phase: int = 0
    blocking: bool = False
    held: bool = False
    setup: int = -1
    access: int = -1
    # a keyed access: the testbench takes its expectation from the wait states of key
    waits: object = None
    mark: int = 0
    key: int = 0
    by_waits: dict = None


@dataclass
class Slot:
    fc: int = 0
    fcat: list = field(default_factory=list)
    frames: list = field(default_factory=list)
    junk: list = field(default_factory=list)
    apb: list = field(default_factory=list)
    comment: str = ""


@dataclass
class Reset:
    cycles: int


@dataclass
class Idle:
    cycles: int


@dataclass
class End:
    cycles: int


@dataclass
class Comment:
    text: str


class Stimulus:
    """The command list of one test case, written out as stim.txt once the model has run."""

    def __init__(self):
        self.items = []

    def add(self, item):
        self.items.append(item)
        return item

    def slot(self, fc=0, comment=""):
        return self.add(Slot(fc=fc, comment=comment))

    def reset(self, cycles):
        self.add(Reset(cycles))

    def idle(self, cycles):
        self.add(Idle(cycles))

    def end(self, cycles):
        self.add(End(cycles))

    def comment(self, text):
        self.add(Comment(text))

    def write(self, addr, data, strb=0xF):
        return self.add(Apb(True, addr, data, strb, blocking=True))

    def read(self, addr, data=None, err=None):
        return self.add(Apb(False, addr, data, err=err, blocking=True))

    def held(self, write, addr, data=None, strb=0xF, err=None):
        """A blocking access whose access phase is held through the reset that follows it."""
        return self.add(Apb(write, addr, data, strb, err, blocking=True, held=True))

    def blocks(self):
        return [item for item in self.items if isinstance(item, Slot)]

    def render(self):
        lines = []
        for item in self.items:
            if isinstance(item, Slot):
                lines.extend(_render_slot(item))
            elif isinstance(item, Apb):
                lines.extend(_render_blocking(item))
            elif isinstance(item, Reset):
                lines.append(f"reset {item.cycles}")
            elif isinstance(item, Idle):
                lines.append(f"idle {item.cycles}")
            elif isinstance(item, End):
                lines.append(f"end {item.cycles}")
            elif isinstance(item, Comment):
                lines.append(f"# {item.text}")
        return "\n".join(lines) + "\n"


def _value(value, width):
    if value is None:
        raise StimulusError("an APB expectation was left unfilled")
    if value == DONT_CARE:
        return DONT_CARE
    return f"{value:0{width}x}"


def _render_keys(access):
    lines = [f"key {access.mark}"] if access.mark else []
    for waits, (data, err) in sorted((access.by_waits or {}).items()):
        data = DONT_CARE if access.write else _value(data, 8)
        lines.append(f"waits {access.key} {waits} {data} {_value(err, 1)}")
    return lines


def _render_blocking(access):
    if access.mark:
        raise StimulusError("only an access in a slot block is keyed")
    return [_render_blocking_line(access)] + _render_keys(access)


def _render_blocking_line(access):
    if access.held and access.write:
        return (f"held write {access.addr:04x} {access.data:08x} {access.strb:x} "
                f"{_value(access.err, 1)}")
    if access.held:
        return f"held read {access.addr:04x} {_value(access.data, 8)} {_value(access.err, 1)}"
    if access.write:
        return f"write {access.addr:04x} {access.data:08x} {access.strb:x}"
    return f"read {access.addr:04x} {_value(access.data, 8)} {_value(access.err, 1)}"


def _render_slot(slot):
    lines = ["slot" + (f"  # {slot.comment}" if slot.comment else "")]
    if slot.fc:
        lines.append(f"fc {slot.fc:x}")
    for phase, value in slot.fcat:
        lines.append(f"fcat {phase} {value:x}")
    for frame in slot.frames:
        words = " ".join(f"{int(word):08x}" for word in frame.words)
        lines.append(f"frame {frame.link} {frame.start} {frame.bcid & 0xFFF:03x} "
                     f"{frame.status:x} {frame.crcxor:04x} {words}")
        for gap in frame.gaps:
            lines.append(f"gap {frame.link} {gap}")
    for link, phase, sof, word in slot.junk:
        lines.append(f"junk {link} {phase} {sof} {word:08x}")
    for access in slot.apb:
        if access.write:
            lines.append(f"apb {access.phase} write {access.addr:04x} {access.data:08x} "
                         f"{access.strb:x} {_value(access.err, 1)}")
        else:
            lines.append(f"apb {access.phase} read {access.addr:04x} {_value(access.data, 8)} "
                         f"{_value(access.err, 1)}")
        lines.extend(_render_keys(access))
    return lines


def _number(text, base=16):
    if text == DONT_CARE:
        return DONT_CARE
    if text == "?":
        return None
    return int(text, base)


def parse(text):
    """Stimulus from stim.txt text. An expectation written as ? is left for the model to fill."""
    stimulus = Stimulus()
    slot = None
    for number, line in enumerate(text.splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        command, args = words[0], words[1:]
        try:
            if command == "slot":
                slot = stimulus.slot()
            elif command in ("reset", "idle", "end"):
                slot = None
                {"reset": stimulus.reset, "idle": stimulus.idle, "end": stimulus.end}[command](
                    int(args[0], 10))
            elif command == "write":
                slot = None
                stimulus.write(int(args[0], 16), int(args[1], 16),
                               int(args[2], 16) if len(args) > 2 else 0xF)
            elif command == "read":
                slot = None
                stimulus.read(int(args[0], 16), _number(args[1]), _number(args[2]))
            elif command == "held":
                slot = None
                if args[0] == "write":
                    stimulus.held(True, int(args[1], 16), int(args[2], 16), int(args[3], 16),
                                  _number(args[4]))
                else:
                    stimulus.held(False, int(args[1], 16), _number(args[2]), err=_number(args[3]))
            elif slot is None:
                raise StimulusError(f"'{command}' outside a slot block")
            elif command == "fc":
                slot.fc = int(args[0], 16)
            elif command == "fcat":
                slot.fcat.append((int(args[0], 10), int(args[1], 16)))
            elif command == "frame":
                words = tuple(int(word, 16) for word in args[5:13])
                if len(words) != 8:
                    raise StimulusError("a frame needs eight payload words")
                slot.frames.append(Frame(int(args[0], 10), int(args[1], 10), int(args[2], 16),
                                         int(args[3], 16), int(args[4], 16), words))
            elif command == "gap":
                link, index = int(args[0], 10), int(args[1], 10)
                frames = [frame for frame in slot.frames if frame.link == link]
                if not frames:
                    raise StimulusError(f"gap on link {link} without a frame in the block")
                frames[-1].gaps = frames[-1].gaps + (index,)
            elif command == "junk":
                slot.junk.append((int(args[0], 10), int(args[1], 10), int(args[2], 10),
                                  int(args[3], 16)))
            elif command == "apb":
                phase = int(args[0], 10)
                if args[1] == "write":
                    slot.apb.append(Apb(True, int(args[2], 16), int(args[3], 16), int(args[4], 16),
                                        _number(args[5]), phase))
                elif args[1] == "read":
                    slot.apb.append(Apb(False, int(args[2], 16), _number(args[3]),
                                        err=_number(args[4]), phase=phase))
                else:
                    raise StimulusError(f"unknown apb kind '{args[1]}'")
            else:
                raise StimulusError(f"unknown command '{command}'")
        except (IndexError, ValueError) as error:
            raise StimulusError(f"line {number}: cannot parse '{line.strip()}' ({error})")
        except StimulusError as error:
            raise StimulusError(f"line {number}: {error}")
    return stimulus
