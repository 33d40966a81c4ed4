import numpy as np

from ilmodel import geometry as geo
from ilmodel import gen, regs, traffic
from ilmodel.case import Case
from ilmodel.chip import Model
from ilmodel.stim import StimulusError, parse


def little_case(skew=0):
    case = Case("check", 1)
    case.start()
    case.skew[:] = skew
    return case


def statuses(case):
    model = case.run()
    return [crossing.status.tolist() for crossing in model.crossings], model


def check_alignment_and_status_precedence():
    case = little_case(3)
    raw = traffic.empty()
    case.slot(raw, fc=1)
    slot = case.slot(raw)
    case.frame(slot, 0).crcxor = 1
    case.frame(slot, 1).bcid = 7
    case.frame(slot, 2).crcxor = 1
    case.frame(slot, 2).bcid = 7
    case.frame(slot, 3).gaps = (5,)
    case.drop(slot, 4)
    case.slot(raw)
    case.finish(raw)
    status, model = statuses(case)
    assert status[0] == [0] * geo.LINKS
    assert status[1][:6] == [1, 2, 1, 3, 3, 0]
    assert status[2][:6] == [0, 0, 0, 3, 3, 0]
    assert [crossing.bcid for crossing in model.crossings] == [0, 1, 2, 3]


def check_alignment_window():
    case = little_case(0)
    raw = traffic.empty()
    case.skew[1] = 8
    slot = case.slot(raw, fc=1)
    case.frame(slot, 2).start = 9
    case.frame(slot, 3).bcid = 1
    case.frame(slot, 4).crcxor = 0x10
    case.slot(raw, links=[link for link in range(geo.LINKS) if link != 2])
    case.finish(raw)
    status, _ = statuses(case)
    assert status[0][:5] == [0, 0, 3, 3, 3]
    assert status[1][:5] == [0, 0, 3, 3, 3]


def check_masked_link_realigns_at_zero():
    case = little_case(2)
    raw = traffic.empty()
    case.slot(raw, fc=1)
    slot = case.slot(raw)
    case.apb_write(slot, 1, regs.link_mask(0), 1 << 6, err=0)
    case.apb_write(slot, 3, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
    case.slot(raw, fc=2)
    slot = case.slot(raw)
    case.apb_write(slot, 1, regs.link_mask(0), 0, err=0)
    case.apb_write(slot, 3, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
    for _ in range(6):
        case.slot(raw)
    case.slot(raw, fc=2)
    case.slot(raw)
    case.slot(raw, fc=1)
    case.finish(raw)
    status, model = statuses(case)
    column = [row[6] for row in status]
    # commits at blocks 2 and 10, masked for crossings 3 to 10, down until the zero at 12
    assert column == [0, 0, 0] + [4] * 8 + [3, 0, 0]
    assert [crossing.epoch for crossing in model.crossings] == [0, 0, 0] + [1] * 8 + [0] * 3


def check_commit_deferral():
    case = little_case(0)
    raw = traffic.empty()
    case.slot(raw, fc=1)
    slot = case.slot(raw)
    case.apb_write(slot, 1, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
    case.slot(raw, fc=2)
    slot = case.slot(raw)
    case.apb_write(slot, 1, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
    case.slot(raw, fc=2)
    for _ in range(8):
        case.slot(raw)
    case.finish(raw, reads=(regs.DEFER_COUNT, regs.COMMIT_COUNT))
    model = case.run()
    # commit in slot 2, resync in slot 4 deferred to slot 8
    assert [crossing.epoch for crossing in model.crossings[:11]] == [0] * 3 + [1] * 6 + [0] * 2
    reads = [item for item in case.stim.items if getattr(item, "blocking", False)]
    assert [access.data for access in reads[-2:]] == [1, 2]


def check_restart_drain():
    case = little_case(4)
    raw = traffic.empty()
    case.slot(raw, fc=1)
    slot = case.slot(raw)
    case.apb_write(slot, 3, regs.CTRL, regs.CTRL_RESTART, err=0)
    case.idle_slot(fc=1)
    for _ in range(5):
        case.idle_slot()
    case.idle_slot()
    case.slot(raw, fc=1)
    case.finish(raw, reads=(regs.CZ_IGNORED_COUNT,))
    model = case.run()
    assert [crossing.block for crossing in model.crossings] == [0, 1, 9, 10]
    assert [crossing.slot_index for crossing in model.crossings] == [0, 1, 8, 9]
    assert [crossing.status.tolist() for crossing in model.crossings][2] == [0] * geo.LINKS
    assert case.stim.items[-2].data == 1


def check_restart_at_phase_zero_and_stop():
    case = little_case(2)
    raw = traffic.empty()
    case.slot(raw, fc=1)
    slot = case.slot(raw)
    case.apb_write(slot, 8, regs.CTRL, regs.CTRL_RESTART, err=0)
    for _ in range(6):
        case.idle_slot()
    case.idle_slot(fc=1)
    slot = case.idle_slot()
    case.apb_write(slot, 8, regs.CTRL, regs.CTRL_RESTART, err=0)
    case.slot(raw, fc=1)
    case.slot(raw)
    case.finish(raw, reads=(regs.CZ_IGNORED_COUNT,))
    model = case.run()
    assert [crossing.block for crossing in model.crossings] == [0, 1, 10, 11, 12]
    assert [crossing.slot_index for crossing in model.crossings] == [0, 1, 8, 9, 10]
    assert case.stim.items[-2].data == 1

def check_stop_cycle_commands():
    # a resync with a commit pending, a test pulse and a crossing-zero in the stop cycle: the
    # crossing-zero is counted, the resync commits nothing and the request is copied into both
    # banks in the cycle after the stop
    case = little_case(1)
    raw = traffic.empty()
    threshold = regs.class_cfg(1)
    case.slot(raw, fc=1)
    slot = case.slot(raw)
    case.apb_write(slot, 2, regs.CTRL, regs.CTRL_RESTART, err=0)
    slot = case.idle_slot()
    case.apb_write(slot, 2, threshold, 9, err=0)
    case.apb_write(slot, 4, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
    for _ in range(4):
        case.idle_slot()
    slot = case.idle_slot()
    refused = case.apb_write(slot, 8, threshold, 11)
    stop = case.idle_slot(fc=0xF)
    late = case.apb_write(stop, 0, threshold, 12)
    case.apb_read(stop, 4, regs.STATUS)
    case.apb_read(stop, 6, regs.CTRL)
    case.slot(raw, fc=1)
    case.slot(raw)
    case.finish(raw, reads=(regs.CZ_IGNORED_COUNT, regs.DEFER_COUNT, regs.COMMIT_COUNT))
    model = case.run()
    assert [crossing.epoch for crossing in model.crossings] == [0] * 5
    assert [int(crossing.settings.class_threshold[0]) for crossing in model.crossings] == \
        [regs.shadow_reset()[threshold] & 0xFFF] * 2 + [9] * 3
    assert (refused.err, late.err) == (1, 0)
    assert [access.data for access in stop.apb[1:]] == [regs.STATUS_WAITING, 0]
    assert [access.data for access in case.stim.items[-4:-1]] == [1, 0, 1]
    assert (regs.IRQ_COMMIT_DONE, refused.access + 1, refused.access + 3) in \
        model.control.irq_causes

    # a resync in a later run commits as usual, with the epoch flipping
    case = little_case(1)
    case.slot(raw, fc=1)
    slot = case.slot(raw)
    case.apb_write(slot, 2, regs.CTRL, regs.CTRL_RESTART, err=0)
    slot = case.idle_slot()
    case.apb_write(slot, 2, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
    for _ in range(6):
        case.idle_slot()
    case.slot(raw, fc=1)
    slot = case.slot(raw)
    case.apb_write(slot, 2, threshold, 9, err=0)
    case.apb_write(slot, 4, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
    case.slot(raw, fc=2)
    case.slot(raw)
    case.finish(raw, reads=(regs.COMMIT_COUNT,))
    model = case.run()
    assert [crossing.epoch for crossing in model.crossings] == [0, 0, 0, 0, 0, 1, 1]
    assert int(model.crossings[-1].settings.class_threshold[0]) == 9
    assert case.stim.items[-2].data == 2


def check_stop_deferred_commit():
    # a commit in drain slot 1 and a resync in drain slot 3 defer the next one to the stop
    # slot, where the deferral ends and the commit is copied into both banks
    case = little_case(1)
    raw = traffic.empty()
    threshold = regs.class_cfg(1)
    case.slot(raw, fc=1)
    slot = case.slot(raw)
    case.apb_write(slot, 2, regs.CTRL, regs.CTRL_RESTART, err=0)
    case.apb_write(slot, 4, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
    slot = case.idle_slot(fc=2)
    case.apb_write(slot, 3, threshold, 9, err=0)
    case.apb_write(slot, 5, regs.CTRL, regs.CTRL_COMMIT_REQUEST, err=0)
    case.idle_slot()
    slot = case.idle_slot(fc=2)
    deferred = case.apb_read(slot, 4, regs.STATUS)
    for _ in range(3):
        case.idle_slot(fc=2)
    stop = case.idle_slot()
    case.apb_read(stop, 4, regs.STATUS)
    case.slot(raw, fc=1)
    case.slot(raw)
    case.finish(raw, reads=(regs.DEFER_COUNT, regs.COMMIT_COUNT))
    model = case.run()
    assert [crossing.epoch for crossing in model.crossings] == [0, 0, 1, 1, 1]
    assert [int(crossing.settings.class_threshold[0]) for crossing in model.crossings][2:] == \
        [9] * 3
    assert deferred.data == (regs.STATUS_RUNNING | regs.STATUS_DRAINING | regs.STATUS_EPOCH
                             | regs.STATUS_COMMIT_PENDING | regs.STATUS_COMMIT_DEFERRED)
    assert stop.apb[0].data == regs.STATUS_WAITING | regs.STATUS_EPOCH
    assert [access.data for access in case.stim.items[-3:-1]] == [1, 2]
    assert model.control.deferred is None


def check_reset_drops_frames_in_flight():
    case = little_case(0)
    raw = traffic.empty()
    case.slot(raw, fc=1)
    for _ in range(8):
        case.slot(raw)
    case.stim.reset(3)
    case.slot(raw, fc=1)
    case.finish(raw)
    model = case.run()
    lines = model.obj_lines()
    assert [int(line.split()[1]) for line in lines] == [0, 1, 2, 9, 10]


def check_stimulus_rules():
    case = little_case(0)
    case.slot(traffic.empty(), fc=1)
    case.stim.end(10)
    try:
        case.run()
    except StimulusError:
        pass
    else:
        raise AssertionError("a test that leaves the slot running must be refused")


def check_text_round_trip():
    case = gen.smoke()
    case.run()
    text = case.stim.render()
    again = Model(parse(text)).run()
    assert again.obj_lines() == case.model.obj_lines()
    plain = [line.split("#", 1)[0].rstrip() for line in text.splitlines()]
    assert parse(text).render().splitlines() == [line for line in plain if line]


def check_deterministic():
    first = gen.link_faults()
    second = gen.link_faults()
    first.run()
    second.run()
    assert first.stim.render() == second.stim.render()
    assert first.model.obj_lines() == second.model.obj_lines()
    assert np.array_equal(first.model.crossings[-1].raw, second.model.crossings[-1].raw)
