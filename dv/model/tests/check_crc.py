import numpy as np

from ilmodel.crc import crc16_bitwise, crc16_bytes, crc16_rows, crc16_words


def check_ccitt_false_check_value():
    assert crc16_bytes(b"123456789") == 0x29B1


def check_word_order_is_msb_first():
    words = (0x31323334, 0x35363738)
    assert crc16_words(words) == crc16_bytes(b"12345678")
    assert crc16_bitwise(words) == crc16_bytes(b"12345678")


def check_implementations_agree():
    rng = np.random.default_rng(5)
    words = rng.integers(0, 1 << 32, (200, 8), dtype=np.uint64).astype(np.uint32)
    rows = crc16_rows(words)
    for index in range(words.shape[0]):
        payload = [int(word) for word in words[index]]
        assert crc16_bitwise(payload) == crc16_words(payload) == int(rows[index])


def check_empty_payload():
    # eight zero words, worked bit by bit
    assert crc16_words([0] * 8) == crc16_bitwise([0] * 8)
    assert crc16_bytes(bytes(32)) == crc16_words([0] * 8)
