import numpy as np

from ilmodel import geometry as geo
from ilmodel import physics, regs

RESET = regs.Settings.from_shadow(regs.shadow_reset())


def towers(classes, eg=None, et=None):
    """Towers with the given classes and e/gamma EM ET, tower ET equal to it unless given."""
    tower_class = np.zeros((geo.ROWS, geo.COLS), dtype=np.int64)
    eg_et = np.zeros((geo.ROWS, geo.COLS), dtype=np.int64)
    for (row, column), value in classes.items():
        tower_class[row, column] = value
    for (row, column), value in (eg or {}).items():
        eg_et[row, column] = value
    tower_et = eg_et.copy() if et is None else et
    flags = np.zeros((geo.ROWS, geo.COLS), dtype=bool)
    return physics.Towers(eg_et, eg_et * 0, tower_class, eg_et, flags, tower_et, flags.copy())


def region(row, column):
    return 8 * ((row - 4) // 2) + (column - 4) // 2


def check_single_isolated_tower():
    # one class-5 tower at (10, 10): only T(10, 10) fires, in plane 5, through B1
    towers_ = towers({(10, 10): 5}, {(10, 10): 50, (10, 11): 3})
    thresholds, enabled = physics.plane_thresholds(RESET)
    fired, to_b1, to_c1 = physics.templates(towers_.tower_class, thresholds, enabled)
    assert fired.sum() == 1 and fired[4, 10 - 3, 10 - 4] and to_b1[4, 7, 6]
    code, eflag, cluster, _ = physics.eg_regions(towers_, RESET)
    assert region(10, 10) == 27
    assert code.flat[27] == 5 and cluster.flat[27] == 53
    assert (np.delete(code.ravel(), 27) == 0).all()
    assert eflag[4].sum() == 1


def check_pair_across_region_rows():
    # towers (11, 10) and (12, 10) of class 4: T(11, 10) fires and assigns to (11, 10), so
    # region 27 has code 4 and cluster 40 + 20, while region 35 has neither flag
    towers_ = towers({(11, 10): 4, (12, 10): 4}, {(11, 10): 40, (12, 10): 20})
    code, _, cluster, _ = physics.eg_regions(towers_, RESET)
    assert code.flat[27] == 4 and cluster.flat[27] == 60
    assert code.flat[35] == 7 and cluster.flat[35] == 0


def check_spoiled_ring_and_quiet_levels():
    # a class-7 tower on A0 of T(10, 10) kills the candidate
    code, _, _, _ = physics.eg_regions(towers({(10, 10): 5, (9, 9): 7}), RESET)
    assert code.flat[27] == 7 and code.flat[18] == 7
    # a class-3 neighbour is quiet for plane 5 but not for plane 3
    code, _, _, _ = physics.eg_regions(towers({(10, 10): 5, (9, 10): 3}), RESET)
    assert code.flat[27] == 5
    code, _, _, _ = physics.eg_regions(towers({(10, 10): 3, (9, 10): 3}), RESET)
    assert code.flat[27] == 7


def check_disabled_plane_and_selfcheck():
    shadow = regs.shadow_reset()
    shadow[regs.PLANE_CTRL] = 0x3F & ~(1 << 4) | 1 << 16
    code, _, _, _ = physics.eg_regions(towers({(10, 10): 5}), regs.Settings.from_shadow(shadow))
    assert code.flat[27] == 7
    # self-check at threshold 5 enables every plane, each with threshold 5
    shadow[regs.PLANE_CTRL] = 1 << 8 | 5 << 16
    settings = regs.Settings.from_shadow(shadow)
    code, eflag, _, _ = physics.eg_regions(towers({(10, 10): 5}), settings)
    assert code.flat[27] == 5 and eflag[:, 3, 3].all()


def check_halo_assignment_dropped():
    # a lone tower in halo row 3 fires T(3, 8) through B1, which is dropped
    code, eflag, _, _ = physics.eg_regions(towers({(3, 8): 2}), RESET)
    assert not eflag.any()
    assert code.flat[region(4, 8)] == 0


def check_jets():
    et = np.zeros((geo.ROWS, geo.COLS), dtype=np.int64)
    et[12:14, 12:14] = 10
    found = physics.jets(towers({}, et=et), RESET)
    assert found == [(8 * 4 + 4, 40, False)]
    # a 2x2 plateau of equal S gives one jet, at its top-left super-tower (5, 5)
    et = np.zeros((geo.ROWS, geo.COLS), dtype=np.int64)
    et[10:14, 10:14] = 10
    found = physics.jets(towers({}, et=et), RESET)
    assert found == [(8 * 3 + 3, 160, False)]
    # below the seed of 32
    et = np.zeros((geo.ROWS, geo.COLS), dtype=np.int64)
    et[12:14, 12:14] = 7
    assert physics.jets(towers({}, et=et), RESET) == []


def check_sum_rounding():
    shadow = regs.shadow_reset()
    shadow[regs.col_factor(0)] = (-513 & 0xFFF) << 16 | 512
    shadow[regs.col_factor(1)] = (-512 & 0xFFF) << 16 | 0x7FF
    settings = regs.Settings.from_shadow(shadow)
    et = np.zeros((geo.ROWS, geo.COLS), dtype=np.int64)
    et[4, 4] = 100
    et[7, 5] = 1
    total, ex, ey, saturated = physics.energy_sums(towers({}, et=et), settings)
    # column 0: (51200 + 512) >> 10 = 50 and (-51300 + 512) >> 10 = -50
    # column 1: (2047 + 512) >> 10 = 2 and (-512 + 512) >> 10 = 0
    assert (total, ex, ey, saturated) == (101, 52, -50, False)
    shadow[regs.SUM_THRESHOLD] = 101
    total, _, _, _ = physics.energy_sums(towers({}, et=et), regs.Settings.from_shadow(shadow))
    assert total == 0


def check_output_words():
    raw = np.zeros((geo.ROWS, geo.COLS), dtype=np.uint32)
    # EM code 0x2E is 46, (46 * 1023 + 512) >> 10 = 46, class 2 under the reset menu
    raw[6, 6] = 0x2E
    raw[12, 12] = 0x2E
    status = np.zeros(geo.LINKS, dtype=np.int64)
    status[35] = geo.STATUS_DOWN
    result = physics.process(raw, status, RESET)
    regions = (region(6, 6), region(12, 12))
    assert regions == (9, 36)
    assert result.payload[0] == 1 << 31 | 2 << 21 | 9 << 15 | 46 == 0x8044802E
    assert result.payload[1] == 1 << 31 | 2 << 21 | 36 << 15 | 46
    assert result.payload[2:12] == [0] * 10
    # super-tower sums of 46 reach the seed: jets at positions 9 and 36, equal, lower first
    assert result.payload[12] == 1 << 31 | 9 << 20 | 46
    assert result.payload[13] == 1 << 31 | 36 << 20 | 46
    assert result.payload[20:23] == [92, 0, 0]
    # link 35 carries rows 22 and 23, halo only
    assert result.payload[23] == 0 and result.payload[24] == 1 << 3
    assert result.payload[25] == 2 << 27 and result.payload[28] == 2 << 18
    words = physics.frame_words(result, 4093, 1, 0)
    assert words[0] >> 20 == 3 and words[0] >> 16 & 0xF == 0b0101
