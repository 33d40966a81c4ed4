import numpy as np

from . import geometry as geo

SATURATED = 0xFF


def tower(em, had=0):
    return (int(had) & 0xFF) << 8 | (int(em) & 0xFF)


def empty():
    return np.zeros((geo.ROWS, geo.COLS), dtype=np.uint32)


def code(energy):
    return int(geo.code_for_energy(energy))


def noise(rng, raw, occupancy, top=4):
    """Small EM and HAD codes on a random share of the empty towers."""
    hit = (rng.random(raw.shape) < occupancy) & (raw == 0)
    em = rng.integers(0, top + 1, raw.shape)
    had = rng.integers(0, top + 1, raw.shape)
    raw[hit] = (had[hit] << 8 | em[hit]).astype(np.uint32)
    return raw


def put(raw, row, column, em, had=0):
    if 0 <= row < geo.ROWS and 0 <= column < geo.COLS:
        raw[row, column] = tower(em, had)


def shower(rng, raw, row, column, energy, partner=None, had_share=0.0):
    """An e/gamma-like deposit, optionally sharing energy with one neighbour (dr, dc)."""
    em = code(energy)
    had = code(energy * had_share) if had_share else 0
    put(raw, row, column, em, had)
    if partner is not None:
        share = rng.uniform(0.15, 0.6)
        put(raw, row + partner[0], column + partner[1], code(energy * share))


def jet(rng, raw, row, column, size, energy):
    """A broad deposit of EM and HAD energy over a size x size block, cut at the grid edge."""
    scale = energy * rng.uniform(0.3, 1.0, (size, size))
    em = geo.code_for_energy(scale * rng.uniform(0.2, 0.6, (size, size)))
    had = geo.code_for_energy(scale * rng.uniform(0.4, 1.0, (size, size)))
    block = raw[row:row + size, column:column + size]
    rows, columns = block.shape
    block[:, :] = (had[:rows, :columns] << 8 | em[:rows, :columns]).astype(np.uint32)


def ring(raw, row, column, em, had=0):
    """Energy on the twelve towers around the 2x2 block whose top-left is (row, column)."""
    for dr in range(-1, 3):
        for dc in range(-1, 3):
            if dr in (0, 1) and dc in (0, 1):
                continue
            put(raw, row + dr, column + dc, em, had)
