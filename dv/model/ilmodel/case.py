from pathlib import Path

import numpy as np

from . import geometry as geo
from . import physics
from . import regs
from .chip import Model, ModelError
from .stim import Apb, Frame, Stimulus


class _AllLinks:
    """Every link of the build in use, as a sequence."""

    def __iter__(self):
        return iter(range(geo.LINKS))

    def __len__(self):
        return geo.LINKS


ALL_LINKS = _AllLinks()


class Case:
    """Builds one test case slot by slot and keeps the generator's own crossing count."""

    def __init__(self, name, seed):
        self.name = name
        self.seed = seed
        self.rng = np.random.default_rng(seed)
        self.stim = Stimulus()
        self.skew = np.zeros(geo.LINKS, dtype=np.int64)
        self.bcid = 0
        self.intents = []
        self.notes = []
        self.model = None

    # setup

    def start(self, settings=None):
        self.stim.reset(8)
        if settings:
            self.configure(settings)

    def configure(self, settings):
        """Blocking shadow writes and a commit request, made at once while the slot waits."""
        for address, value in settings.items():
            self.stim.write(address, value)
        self.stim.write(regs.CTRL, regs.CTRL_COMMIT_REQUEST)
        self.stim.read(regs.CTRL, 0, 0)
        for address, value in settings.items():
            self.stim.read(address, regs.readback(address, value), 0)
        self.stim.idle(4)

    # slots

    def slot(self, raw=None, fc=0, links=ALL_LINKS, comment=""):
        """A slot block that carries a crossing, with frames for the given links."""
        slot = self.stim.slot(fc, comment)
        self.bcid = 0 if fc & 1 else (self.bcid + 1) % 4096
        if raw is not None:
            self.frames(slot, raw, links)
        return slot

    def idle_slot(self, fc=0, comment=""):
        """A slot block that carries no crossing (draining or stopped)."""
        return self.stim.slot(fc, comment)

    def frames(self, slot, raw, links=ALL_LINKS, bcid=None):
        words = geo.pack_links(raw)
        if not geo.WORD_USED.all():
            # words past the last column are framed and ignored, so they carry noise
            noise = self.rng.integers(0, 1 << 32, words.shape, dtype=np.uint32)
            words = np.where(geo.WORD_USED, words, noise)
        words = words.tolist()
        status = self.rng.integers(0, 16, geo.LINKS).tolist()
        bcid = self.bcid if bcid is None else bcid
        for link in links:
            slot.frames.append(Frame(link, int(self.skew[link]), bcid, status[link], 0,
                                     tuple(words[link])))

    @staticmethod
    def frame(slot, link):
        for frame in slot.frames:
            if frame.link == link:
                return frame
        raise KeyError(f"no frame on link {link}")

    @staticmethod
    def drop(slot, link):
        slot.frames = [frame for frame in slot.frames if frame.link != link]

    def apb_write(self, slot, phase, address, data, strb=0xF, err=None):
        """An in-block write; err is what the generator intends, and the model must agree."""
        access = Apb(True, address, data, strb, phase=phase)
        slot.apb.append(access)
        if err is not None:
            self.intents.append((access, err))
        return access

    def apb_read(self, slot, phase, address, data=None, err=None):
        access = Apb(False, address, data, err=err, phase=phase)
        slot.apb.append(access)
        return access

    def finish(self, raw=None, links=ALL_LINKS, reads=()):
        """Last crossing with a restart request, six drain slots, final reads, end."""
        slot = self.slot(raw, links=links, comment="last crossing, restart")
        self.apb_write(slot, 2, regs.CTRL, regs.CTRL_RESTART, err=0)
        for _ in range(6):
            self.idle_slot(comment="drain")
        self.stim.idle(4)
        for address in reads:
            self.stim.read(address)
        self.stim.end(24)

    # output

    def run(self):
        self.model = Model(self.stim).run()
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
        if geo.CURRENT is not geo.FULL:
            header = [f"{header[0]} for the {geo.CURRENT.name} build"]
        (folder / "stim.txt").write_text("\n".join(header) + "\n" + self.stim.render())
        lines = header + [f"note {self.name}: {len(self.model.crossings)} crossings"]
        lines += [f"note {text}" for text in self.notes]
        lines.append(f"note {physics.priority_summary(self.model.crossings)}")
        lines += self.model.obj_lines()
        (folder / "expect.txt").write_text("\n".join(lines) + "\n")
