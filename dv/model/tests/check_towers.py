import numpy as np

from ilmodel import geometry as geo
from ilmodel import physics, regs


def settings(changes):
    shadow = regs.shadow_reset()
    shadow.update(changes)
    return regs.Settings.from_shadow(shadow)


def one_tower(em_code, had_code, row=10, column=10, status=None, changes=None):
    raw = np.zeros((geo.ROWS, geo.COLS), dtype=np.uint32)
    raw[row, column] = had_code << 8 | em_code
    status = np.zeros(geo.LINKS, dtype=np.int64) if status is None else status
    towers = physics.calibrate(raw, status, settings(changes or {}))
    return towers, row, column


def check_energy_decode_corners():
    assert geo.ENERGY[0x00] == 0
    assert geo.ENERGY[0x1F] == 31
    assert geo.ENERGY[0x20] == 32
    assert geo.ENERGY[0x3F] == 63
    assert geo.ENERGY[0x40] == 64
    assert geo.ENERGY[0x41] == 66
    assert geo.ENERGY[0xE0] == 2048
    assert geo.ENERGY[0xFE] == 3968
    assert geo.ENERGY[0xFF] == 4032
    assert all(geo.ENERGY[code] < geo.ENERGY[code + 1] for code in range(255))


def check_layer_et():
    # k = 1023: (3968 * 1023 + 512) >> 10 = 3964, (31 * 1023 + 512) >> 10 = 31
    towers, row, column = one_tower(0xFE, 0x1F)
    assert towers.em[row, column] == 3964
    assert towers.had[row, column] == 31
    assert towers.tower_et[row, column] == 3995
    # k = 512: (3968 * 512 + 512) >> 10 = 1984, (1 * 512 + 512) >> 10 = 1
    towers, row, column = one_tower(0xFE, 0x01, changes={regs.row_factor(10): 512 << 16 | 512})
    assert towers.em[row, column] == 1984
    assert towers.had[row, column] == 1
    # k = 0 leaves only the saturation marker
    towers, row, column = one_tower(0xFF, 0xFE, changes={regs.row_factor(10): 0})
    assert towers.em[row, column] == 4095 and towers.had[row, column] == 0
    assert towers.eg_sat[row, column] and towers.tower_sat[row, column]


def check_saturation_flags():
    towers, row, column = one_tower(0x10, 0xFF)
    assert towers.had[row, column] == 4095
    assert not towers.eg_sat[row, column]
    assert towers.tower_sat[row, column]
    assert towers.tower_et[row, column] == 4095 + 16


def check_link_overrides():
    status = np.zeros(geo.LINKS, dtype=np.int64)
    # tower (10, 10): link 12 * (10 mod 3) + 10 // 2 = 17
    assert geo.TOWER_LINK[10, 10] == 17
    for value in (geo.STATUS_CRC, geo.STATUS_BCID, geo.STATUS_DOWN):
        status[17] = value
        towers, row, column = one_tower(0xFF, 0xFF, status=status)
        assert towers.tower_class[row, column] == 7
        assert towers.eg_et[row, column] == 0 and towers.tower_et[row, column] == 0
        assert not towers.eg_sat[row, column] and not towers.tower_sat[row, column]
    status[17] = geo.STATUS_MASKED
    towers, row, column = one_tower(0x30, 0, status=status)
    assert towers.tower_class[row, column] == 0 and towers.tower_et[row, column] == 0


def check_geometry_mask_after_link_override():
    # group of (10, 10) is 12 * 5 + 5 = 65, bit 1 of GEOM_MASK[2]
    status = np.zeros(geo.LINKS, dtype=np.int64)
    mask = {regs.geom_mask(2): 1 << 1}
    towers, row, column = one_tower(0x60, 0x02, status=status, changes=mask)
    assert towers.tower_class[row, column] == 0
    assert towers.eg_et[row, column] == 0
    assert towers.tower_et[row, column] == towers.em[row, column] + towers.had[row, column] > 0
    status[17] = geo.STATUS_CRC
    towers, row, column = one_tower(0x60, 0x02, status=status, changes=mask)
    assert towers.tower_class[row, column] == 0 and towers.tower_et[row, column] == 0


def check_payload_packing():
    raw = np.zeros((geo.ROWS, geo.COLS), dtype=np.uint32)
    raw[4, 7] = 0x1234
    raw[5, 7] = 0xABCD
    words = geo.pack_links(raw)
    # rows 4 and 5 ride on link 2 + 12 * (7 mod 3) = 14, column 7 is word (7 // 3) + 1 = 3
    assert words[14, 2] == 0xABCD1234
    assert np.count_nonzero(words) == 1
    back = geo.unpack_links(words, np.ones(geo.LINKS, dtype=bool))
    assert (back == raw).all()


def check_wide_masks_from_numpy_values():
    shadow = regs.shadow_reset()
    shadow[regs.geom_mask(4)] = np.int64(1 << 15)
    shadow[regs.geom_mask(2)] = np.int64(1 << 31)
    shadow[regs.link_mask(1)] = np.int64(1 << 3)
    decoded = regs.Settings.from_shadow(shadow)
    assert np.flatnonzero(decoded.geom_mask).tolist() == [95, 143]
    assert np.flatnonzero(decoded.link_mask).tolist() == [35]
