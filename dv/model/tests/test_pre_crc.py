# Link CRC and frame layout of the preprocessor

import numpy as np

from model import preproc as pre


def crc_bits(words):
    crc = 0xFFFF
    for word in words:
        for bit in range(63, -1, -1):
            feedback = ((crc >> 15) & 1) ^ ((word >> bit) & 1)
            crc = ((crc << 1) & 0xFFFF) ^ (0x1021 if feedback else 0)
    return crc


def test_crc_against_bit_serial():
    rng = np.random.default_rng(3)
    for trial in range(300):
        words = [int(value) for value in rng.integers(0, 1 << 63, size=9, dtype=np.uint64)]
        if trial % 10 == 0:
            words = [0] * 9
        if trial % 10 == 1:
            words = [pre.WORD_MASK] * 9
        assert pre.crc16(words) == crc_bits(words)


def test_frame_layout():
    et = np.arange(pre.CHANNELS) * 3 + 1
    timing = np.zeros(pre.CHANNELS, dtype=bool)
    timing[[5, 62]] = True
    words = pre.link_frame(et, timing, 0xABC, 21, True)
    assert len(words) == 10
    assert words[0] & 0xFFF == 0xABC
    assert (words[0] >> 16) & 0x1F == 21
    assert (words[0] >> 24) & 1 == 1
    assert words[0] >> 32 == (1 << 2) | (1 << 31)
    assert words[0] & ~((1 << 12) - 1 | (0x1F << 16) | (1 << 24) | (((1 << 32) - 1) << 32)) == 0
    for row in range(pre.ROWS):
        beat, j = divmod(row, 4)
        tower = (words[1 + beat] >> (16 * j)) & 0xFFFF
        assert tower == int(et[2 * row]) | (int(et[2 * row + 1]) << 8)
    assert words[9] == crc_bits(words[:9])
