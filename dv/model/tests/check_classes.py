import numpy as np

from ilmodel import physics, regs


def menu():
    shadow = regs.shadow_reset()
    classes = {1: (6, 1), 2: (14, 1), 3: (30, 0), 4: (30, 1), 5: (90, 1), 6: (250, 1)}
    for code, (threshold, electron) in classes.items():
        shadow[regs.class_cfg(code)] = electron << 16 | threshold
    shadow[regs.QUIET_BOUND] = 5
    for index, edge in enumerate((10, 25, 60, 150, 400)):
        shadow[regs.band_edge(index)] = edge
    for band, cut in enumerate((128, 96, 64, 48, 32, 24)):
        shadow[regs.ratio_cut(band)] = cut
    return regs.Settings.from_shadow(shadow)


def classify(em, had, settings):
    return int(physics.classify(np.array([em]), np.array([had]), settings)[0])


def check_hand_worked_class_coder():
    settings = menu()
    # EM 20 is in band 1 (cut 96), passes the cut and reaches electron codes 1 and 2
    assert classify(20, 0, settings) == 2
    # HAD 10 fails the cut (2560 > 1920) and 30 is not below the code-3 bound of 30
    assert classify(20, 10, settings) == 7
    # HAD 9 fails the cut too, and 29 < 30 gives the quiet-mode code 3
    assert classify(20, 9, settings) == 3
    # EM 3 and HAD 1 pass the band-0 cut (256 <= 384), reach no threshold and 4 < 5 is quiet
    assert classify(3, 1, settings) == 0
    assert classify(0, 0, settings) == 0
    # EM 35 lies between the code-3 quiet level and code 5, so it is electron code 4
    assert classify(35, 0, settings) == 4
    # EM 100 is in band 3 (cut 48), HAD 18 passes (4608 <= 4800) and HAD 19 fails
    assert classify(100, 18, settings) == 5
    assert classify(100, 19, settings) == 7
    # a saturated EM layer is an electron in the top band
    assert classify(4095, 0, settings) == 6


def check_reset_menu():
    settings = regs.Settings.from_shadow(regs.shadow_reset())
    # thresholds 16c, bound 8, band edges 64(i + 1), all cuts 64
    assert classify(0, 0, settings) == 0
    assert classify(7, 0, settings) == 0
    assert classify(8, 0, settings) == 7
    assert classify(16, 0, settings) == 1
    assert classify(16, 4, settings) == 1
    assert classify(16, 5, settings) == 7
    assert classify(96, 0, settings) == 6
    assert classify(1000, 0, settings) == 6


def check_band_edges_inclusive():
    settings = menu()
    # EM 25 reaches edge 25 (band 2, cut 64), and HAD 6 passes (1536 <= 1600)
    assert classify(25, 6, settings) == 2
    # EM 24 stays in band 1 (cut 96), and HAD 9 just passes (2304 <= 2304)
    assert classify(24, 9, settings) == 2
    assert classify(24, 10, settings) == 7
