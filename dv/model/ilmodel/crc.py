import numpy as np

POLY = 0x1021
INIT = 0xFFFF


def crc16_bitwise(words, crc=INIT):
    """One bit at a time, word bit 31 first, as the specification states it."""
    for word in words:
        for bit in range(31, -1, -1):
            feedback = ((crc >> 15) ^ (word >> bit)) & 1
            crc = (crc << 1) & 0xFFFF
            if feedback:
                crc ^= POLY
    return crc


def _make_table():
    table = []
    for byte in range(256):
        crc = byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ POLY) if crc & 0x8000 else crc << 1
            crc &= 0xFFFF
        table.append(crc)
    return table


TABLE = _make_table()
TABLE_ARRAY = np.array(TABLE, dtype=np.uint32)


def _make_wide_table():
    """Register after shifting two zero bytes through it, for every register value."""
    crc = np.arange(1 << 16, dtype=np.uint32)
    for _ in range(2):
        crc = ((crc << 8) & 0xFFFF) ^ TABLE_ARRAY[crc >> 8]
    return crc


# a 16-bit chunk c moves the register r to WIDE_TABLE[r ^ c]
WIDE_TABLE = _make_wide_table()


def crc16_bytes(data, crc=INIT):
    for byte in data:
        crc = ((crc << 8) & 0xFFFF) ^ TABLE[(crc >> 8) ^ byte]
    return crc


def crc16_words(words, crc=INIT):
    for word in words:
        for shift in (24, 16, 8, 0):
            crc = ((crc << 8) & 0xFFFF) ^ TABLE[(crc >> 8) ^ ((word >> shift) & 0xFF)]
    return crc


def crc16_rows(words):
    """CRC of every row of an (n, 8) word array."""
    words = np.asarray(words, dtype=np.uint32)
    crc = np.full(words.shape[0], INIT, dtype=np.uint32)
    for index in range(words.shape[1]):
        crc = WIDE_TABLE[crc ^ (words[:, index] >> 16)]
        crc = WIDE_TABLE[crc ^ (words[:, index] & 0xFFFF)]
    return crc
