from fractions import Fraction

import numpy as np

from ilmodel import geometry as geo
from ilmodel import physics, regs

GOOD = np.zeros(geo.FULL.rows * 3 // 2, dtype=np.int64)


def settings(enable=True, quiet=16, min_count=1, fallback=0, seed=32):
    shadow = regs.shadow_reset()
    shadow[regs.PILEUP_CTRL] = quiet << 16 | min_count << 8 | int(enable)
    shadow[regs.PILEUP_FALLBACK] = fallback
    shadow[regs.JET_SEED] = seed
    return regs.Settings.from_shadow(shadow)


def towers_of(supers):
    """Towers whose super-tower sums are the given ones, all of it in the top-left tower."""
    supers = np.asarray(supers, dtype=np.int64)
    et = np.zeros((geo.ROWS, geo.COLS), dtype=np.int64)
    et[0::2, 0::2] = supers
    flags = np.zeros((geo.ROWS, geo.COLS), dtype=bool)
    zeros = np.zeros_like(et)
    return physics.Towers(zeros, zeros, zeros, zeros, flags, et, flags.copy())


def uniform(value):
    return np.full((geo.ROWS // 2, geo.COLS // 2), value, dtype=np.int64)


def spec_links(i, j):
    """The two links of super-tower (i, j), as the interface specification writes them."""
    half = geo.ROWS // 2
    return half * (2 * j % 3) + i, half * ((2 * j + 1) % 3) + i


def check_uniform_background():
    # every S is 12 and quiet: Nq 144, sum 1728, P = 9 * 12 = 108
    estimate = physics.pileup(towers_of(uniform(12)), GOOD, settings())
    assert (estimate.quiet_count, estimate.quiet_sum, estimate.estimate) == (144, 1728, 108)
    assert not estimate.fallback

    # four busy super-towers of a jet leave 140: R(140) = 589894 div 140 = 4213, and
    # (1680 * 4213 + 32768) >> 16 = 7110608 >> 16 = 108
    supers = uniform(12)
    supers[5:7, 5:7] = 40
    estimate = physics.pileup(towers_of(supers), GOOD, settings())
    assert (estimate.quiet_count, estimate.quiet_sum, estimate.estimate) == (140, 1680, 108)

    # one quiet super-tower at 5: sum 1721, (1721 * 4096 + 32768) >> 16 = 108 (107.56 rounded)
    supers = uniform(12)
    supers[0, 0] = 5
    estimate = physics.pileup(towers_of(supers), GOOD, settings())
    assert (estimate.quiet_count, estimate.quiet_sum, estimate.estimate) == (144, 1721, 108)

    # S equal to the threshold is busy
    estimate = physics.pileup(towers_of(uniform(16)), GOOD, settings(quiet=16))
    assert estimate.quiet_count == 0 and estimate.fallback


def seven_quiet():
    # 137 busy super-towers and seven quiet ones summing to 143
    supers = uniform(200)
    for index, value in enumerate((20, 20, 20, 20, 20, 20, 23)):
        supers[index, 11 - index] = value
    return towers_of(supers)


def check_minimum_count():
    # R(7) = 589827 div 7 = 84261, (143 * 84261 + 32768) >> 16 = 12082091 >> 16 = 184
    assert physics.reciprocal(7) == 84261
    towers = seven_quiet()
    for min_count, fallback in ((6, False), (7, False), (8, True)):
        estimate = physics.pileup(towers, GOOD, settings(quiet=32, min_count=min_count, fallback=777))
        assert estimate.quiet_count == 7 and estimate.quiet_sum == 143
        assert estimate.fallback == fallback
        assert estimate.estimate == (777 if fallback else 184)

    # a minimum of 0 acts as 1
    supers = uniform(200)
    supers[3, 3] = 10
    estimate = physics.pileup(towers_of(supers), GOOD, settings(min_count=0, fallback=5))
    assert (estimate.quiet_count, estimate.estimate, estimate.fallback) == (1, 90, False)
    estimate = physics.pileup(towers_of(uniform(200)), GOOD, settings(min_count=0, fallback=5))
    assert (estimate.quiet_count, estimate.estimate, estimate.fallback) == (0, 5, True)


def check_all_and_none_quiet():
    # all quiet at the largest threshold, none quiet at threshold 0
    supers = np.arange(144, dtype=np.int64).reshape(12, 12)
    estimate = physics.pileup(towers_of(supers), GOOD, settings(quiet=4095))
    total = int(supers.sum())
    assert (estimate.quiet_count, estimate.quiet_sum) == (144, total)
    assert estimate.estimate == (total * 4096 + 32768) >> 16 == 644
    estimate = physics.pileup(towers_of(supers), GOOD, settings(quiet=0, fallback=0xFFFF))
    assert (estimate.quiet_count, estimate.quiet_sum, estimate.estimate) == (0, 0, 0xFFFF)
    assert estimate.fallback


def check_excluded_halo_row():
    # links 0, 12 and 24 carry rows 0 and 1, so all of super-tower row 0 is excluded whatever
    # the status, and none of it counts
    towers = towers_of(uniform(12))
    for kind in (geo.STATUS_MASKED, geo.STATUS_CRC, geo.STATUS_BCID, geo.STATUS_DOWN):
        status = GOOD.copy()
        status[[0, 12, 24]] = kind
        estimate = physics.pileup(towers, status, settings())
        assert estimate.excluded[0].all() and not estimate.excluded[1:].any()
        assert (estimate.quiet_count, estimate.quiet_sum, estimate.estimate) == (132, 1584, 108)

    # link 0 alone: columns 2j and 2j + 1 hold a column of link 0 unless j mod 3 is 2
    status = GOOD.copy()
    status[0] = geo.STATUS_CRC
    estimate = physics.pileup(towers, status, settings())
    assert list(np.flatnonzero(estimate.excluded[0])) == [0, 1, 3, 4, 6, 7, 9, 10]
    assert estimate.quiet_count == 136


def check_exclusion_against_link_pairs():
    for link in range(geo.LINKS):
        status = GOOD.copy()
        status[link] = geo.STATUS_DOWN
        excluded = physics.excluded_super_towers(status)
        expected = np.array([[link in spec_links(i, j) for j in range(12)] for i in range(12)])
        assert (excluded == expected).all(), link


def check_excluded_flag_against_nine_links():
    half = geo.ROWS // 2
    for link in range(geo.LINKS):
        status = GOOD.copy()
        status[link] = geo.STATUS_MASKED
        flags = physics.window_excluded(physics.excluded_super_towers(status))
        for position in range(geo.REGIONS):
            i, j = 2 + position // 8, 2 + position % 8
            nine = {half * m + row for m in range(3) for row in (i - 1, i, i + 1)}
            assert flags.flat[position] == (link in nine), (link, position)


def check_reciprocal_against_fractions():
    for count in range(1, 145):
        exact = Fraction(9 * 65536, count)
        assert physics.reciprocal(count) == int(exact + Fraction(1, 2)), count
        assert physics.reciprocal(count) < 1 << 20

    # P stays within the error that the rounding of R allows of nine times the mean
    rng = np.random.default_rng(5)
    for _ in range(2000):
        count = int(rng.integers(1, 145))
        total = int(rng.integers(0, 4094 * count + 1))
        estimate = (total * physics.reciprocal(count) + 32768) >> 16
        error = abs(Fraction(estimate) - Fraction(9 * total, count))
        assert error <= Fraction(1, 2) + Fraction(total, 2 * 65536), (count, total)


def check_width_limits():
    # quiet threshold 4095 and every S 4094
    estimate = physics.pileup(towers_of(uniform(4094)), GOOD, settings(quiet=4095, min_count=144))
    assert (estimate.quiet_count, estimate.quiet_sum) == (144, 144 * 4094)
    assert estimate.quiet_sum < 1 << 20
    assert estimate.quiet_sum * physics.reciprocal(144) < 1 << 32
    assert estimate.estimate == 36846 and not estimate.fallback
    for count in range(1, 145):
        assert count * 4094 * physics.reciprocal(count) < 1 << 32

    # the same through calibration: 0xFE, 0x60 and 0x02 give tower ET 3964, 128 and 2
    raw = np.zeros((geo.ROWS, geo.COLS), dtype=np.uint32)
    raw[0::2, 0::2] = 0xFE
    raw[0::2, 1::2] = 0x60
    raw[1::2, 0::2] = 0x02
    result = physics.process(raw, GOOD, settings(quiet=4095, min_count=144))
    assert (physics.super_towers(result.towers.tower_et) == 4094).all()
    assert result.payload[24] == 144 << 20 | 36846 << 4
    assert result.payload[12:20] == [0] * 8


def check_drop_at_tail():
    ranked = [(20, 300, False), (9, 200, True), (1, 151, False), (2, 150, False),
              (40, 150, True), (3, 90, False)]
    estimate = physics.Pileup(True, 150, 100, 0, False, np.zeros((12, 12), dtype=bool), None)
    assert physics.subtract(ranked, estimate) == [(20, 150, False, False), (9, 50, True, False),
                                                  (1, 1, False, False)]
    estimate.estimate = 0
    assert len(physics.subtract(ranked, estimate)) == 6
    estimate.estimate = 300
    assert physics.subtract(ranked, estimate) == []


def check_jet_words_with_subtraction():
    # tower ET 2 everywhere (S 8), quiet below 10, seed 9, and a CRC error on link 20, which
    # zeroes columns 1, 4, 7 and so on of rows 16 and 17
    raw = np.full((geo.ROWS, geo.COLS), 0x02, dtype=np.uint32)
    raw[8:10, 8:10] = 0x0A
    raw[8:10, 16:18] = 0x03
    raw[14:16, 14:16] = 0x03
    raw[18:20, 8:10] = 0x05
    status = GOOD.copy()
    status[20] = geo.STATUS_CRC
    menu = settings(quiet=10, seed=9)
    result = physics.process(raw, status, menu)

    # row 8 loses j = 0, 2, 3, 5, 6, 8, 9 and 11, and four super-towers are busy:
    # R(132) = 589890 div 132 = 4468, (1056 * 4468 + 32768) >> 16 = 72
    estimate = result.pileup
    assert list(np.flatnonzero(estimate.excluded[8])) == [0, 2, 3, 5, 6, 8, 9, 11]
    assert estimate.excluded.sum() == 8
    assert (estimate.quiet_count, estimate.quiet_sum, estimate.estimate) == (132, 1056, 72)

    # W before P: (4, 4) 40 + 64 = 104, (4, 8) 12 + 64 = 76, (9, 4) 20 + 40 + 4 + 8 + 4 = 76
    # beside the link, and (7, 7) 12 + 40 + 4 + 8 + 4 = 68, which is dropped
    assert result.jets == [(18, 104, False), (22, 76, False), (58, 76, False), (45, 68, False)]
    words = result.payload[12:20]
    assert words[0] == 1 << 31 | 18 << 20 | 32
    assert words[1] == 1 << 31 | 22 << 20 | 4
    assert words[2] == 1 << 31 | 1 << 26 | 58 << 20 | 4
    assert words[3:] == [0] * 5
    assert result.payload[24] == 132 << 20 | 72 << 4

    # the monitoring counts the jets before subtraction
    assert len(physics.jets(result.towers, menu)) == 4


def check_disabled_unchanged():
    rng = np.random.default_rng(9)
    plain = settings(enable=False, quiet=16, min_count=1, fallback=0)
    loaded = settings(enable=False, quiet=4095, min_count=200, fallback=0xFFFF)
    for _ in range(30):
        raw = (rng.integers(0, 40, (geo.ROWS, geo.COLS))
               * (rng.random((geo.ROWS, geo.COLS)) < 0.4)).astype(np.uint32)
        status = np.where(rng.random(geo.LINKS) < 0.1, rng.integers(1, 5, geo.LINKS), 0)
        first = physics.process(raw, status, plain)
        second = physics.process(raw, status, loaded)
        assert first.payload == second.payload
        assert first.payload[24] >> 4 == 0
        assert all(word >> 26 & 1 == 0 for word in first.payload[12:20])
        assert [word >> 31 for word in first.payload[12:20]] == [1] * len(first.jets) + [0] * (
            8 - len(first.jets))


def check_reduced_build():
    geo.use(geo.REDUCED)
    try:
        # nine super-towers on links 0 to 8, link L carries rows 2(L mod 3) and up
        good = np.zeros(geo.LINKS, dtype=np.int64)
        supers = np.array([[4, 8, 12], [40, 100, 4], [6, 6, 5000]])
        towers = towers_of(supers)
        estimate = physics.pileup(towers, good, settings(quiet=16))
        assert (estimate.quiet_count, estimate.quiet_sum) == (6, 40)
        assert estimate.estimate == (40 * physics.reciprocal(6) + 32768) >> 16 == 60
        status = good.copy()
        status[3] = geo.STATUS_DOWN
        estimate = physics.pileup(towers, status, settings(quiet=16, min_count=5, fallback=33))
        expected = np.array([[spec_links(i, j) for j in range(3)] for i in range(3)])
        assert (estimate.excluded == (expected == 3).any(axis=2)).all()
        assert (estimate.quiet_count, estimate.estimate, estimate.fallback) == (4, 33, True)
        assert physics.reciprocal(9) == 65536
    finally:
        geo.use(geo.FULL)
