import itertools

import numpy as np

from ilmodel import gen_trigger
from ilmodel import geometry as geo
from ilmodel import physics, regs

RESET = regs.Settings.from_shadow(regs.shadow_reset())

# region with top-left tower (10, 10) and its index
TOP, LEFT = 10, 10
REGION = 8 * ((TOP - 4) // 2) + (LEFT - 4) // 2

# pairs of priority positions whose templates never both fire, against those that can fire
# together but assign at least two rows apart
NEVER_BOTH = {(1, 2), (2, 3), (4, 5), (5, 6), (1, 4), (2, 5), (3, 6), (2, 4), (3, 5)}


def classes(cells):
    """Class 1 (E in plane 1) on the given towers, class 0 (Q) on every other."""
    grid = np.zeros((geo.ROWS, geo.COLS), dtype=np.int64)
    for row, column in cells:
        grid[row, column] = 1
    return grid


def tower_classes(grid):
    zero = np.zeros_like(grid)
    flags = zero.astype(bool)
    return physics.Towers(zero, zero, grid, zero, flags, zero, flags)


def plane_one(grid):
    thresholds, enabled = physics.plane_thresholds(RESET)
    fired, to_b1, to_c1 = physics.templates(grid, thresholds, enabled)
    return fired[0], to_b1[0], to_c1[0]


def check_no_two_templates_assign_into_one_region():
    # Q is the best case for every tower outside the inner 2x2 of both templates, because
    # the template function only reads it through Q, so the inner towers decide alone
    for first, second in itertools.combinations(range(1, 7), 2):
        inner = sorted(set(gen_trigger.inner_towers(gen_trigger.template_origin(3, 3, first)))
                       | set(gen_trigger.inner_towers(gen_trigger.template_origin(3, 3, second))))
        both_fire = False
        for bits in itertools.product((0, 1), repeat=len(inner)):
            grid = classes([tower for tower, bit in zip(inner, bits) if bit])
            assigning, firing = physics.priority_positions(tower_classes(grid), RESET)
            mask = int(assigning[0].flat[REGION])
            fires = int(firing[0].flat[REGION])
            assert mask & (mask - 1) == 0, (first, second, bits)
            both_fire |= fires >> (first - 1) & fires >> (second - 1) & 1 == 1
        assert both_fire == ((first, second) not in NEVER_BOTH), (first, second)


def check_assigned_towers_two_apart():
    # every pattern of E and Q on four rows and three columns covers the inner towers of any
    # two templates whose assigned towers could be neighbours
    rows, columns = range(TOP - 1, TOP + 3), range(LEFT, LEFT + 3)
    window = [(row, column) for row in rows for column in columns]
    for bits in itertools.product((0, 1), repeat=len(window)):
        fired, to_b1, to_c1 = plane_one(classes([tower for tower, bit in zip(window, bits)
                                                 if bit]))
        b1 = np.argwhere(to_b1)
        c1 = np.argwhere(to_c1) + (1, 0)
        assigned = np.concatenate([b1, c1])
        assert len(assigned) == fired.sum()
        for one, other in itertools.combinations(assigned, 2):
            assert np.abs(one - other).max() >= 2, (bits, one, other)


def check_decoy_combinations():
    # in the reduced build the six templates of its one region are all the templates, and
    # classes 2, 1 and 0 are E of the winning plane, E of the lower plane and Q of both
    previous = geo.CURRENT
    geo.use(geo.REDUCED)
    try:
        settings = regs.Settings.from_shadow(regs.shadow_reset())
        found = set()
        for first, second in itertools.combinations(range(1, 7), 2):
            inner = sorted(set(gen_trigger.inner_towers(gen_trigger.template_origin(0, 0, first)))
                           | set(gen_trigger.inner_towers(
                               gen_trigger.template_origin(0, 0, second))))
            for values in itertools.product((0, 1, 2), repeat=len(inner)):
                grid = np.zeros((geo.ROWS, geo.COLS), dtype=np.int64)
                for tower, value in zip(inner, values):
                    grid[tower] = value
                assigning, firing = physics.priority_positions(tower_classes(grid), settings)
                assigning, firing = assigning[:, 0, 0], firing[:, 0, 0]
                for decoy, winner in ((first, second), (second, first)):
                    if assigning[1] != 1 << (winner - 1):
                        continue
                    for plane, kind in ((1, "same"), (0, "lower")):
                        if kind == "same" and 1 in values:
                            continue
                        if firing[plane] >> (decoy - 1) & 1 and not (
                                assigning[plane] >> (decoy - 1) & 1):
                            found.add((kind, decoy, winner))
    finally:
        geo.use(previous)
    assert found == set(gen_trigger.DECOYS), sorted(found ^ set(gen_trigger.DECOYS))


def check_priority_patterns():
    # every decoy of eg_priority fires where it should, and the summary counts them
    case = gen_trigger.TRIGGER_TESTS["eg_priority"]()
    model = case.run()
    assert len(case.notes) == len(gen_trigger.priority_cases())
    summary = physics.priority_summary(model.crossings)
    assert "0 with more than one template" in summary, summary
    assert "16 where a template ahead" in summary and "8 where one fired" in summary, summary
