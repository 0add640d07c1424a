# =============================================================================
# test_secded.py : checks of the Hsiao (72,64) codec
# =============================================================================

import itertools
import os
import random
import sys

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))

from pdm_tb import secded  # noqa: E402

ROTATIONS = (0x1F, 0x3E, 0x7C, 0xF8, 0xF1, 0xE3, 0xC7, 0x8F)


# -----------------------------------------------------------------------------
# Reference built by hand from the column table
# -----------------------------------------------------------------------------
def table_columns():
    columns = []
    for a in range(8):
        for b in range(a + 1, 8):
            for c in range(b + 1, 8):
                columns.append((1 << a) | (1 << b) | (1 << c))
    return columns + list(ROTATIONS)


def parity_check(word):
    columns = table_columns()
    check = 0
    for j in range(8):
        ones = 0
        for i in range(64):
            if columns[i] >> j & 1 and word >> i & 1:
                ones += 1
        check |= (ones & 1) << j
    return check


def words(seed, count):
    rng = random.Random(seed)
    out = [0, (1 << 64) - 1, 0x5555_5555_5555_5555, 0x0123_4567_89AB_CDEF]
    out += [rng.getrandbits(64) for _ in range(count)]
    return out


# -----------------------------------------------------------------------------
# Column table
# -----------------------------------------------------------------------------
def test_columns_match_the_table():
    columns = secded.DATA_COLUMNS
    assert len(columns) == 64
    assert columns[0] == 0x07 and columns[1] == 0x0B and columns[2] == 0x13
    assert columns[55] == 0xE0
    assert tuple(columns[56:]) == ROTATIONS
    assert list(columns) == table_columns()
    assert secded.CHECK_COLUMNS == tuple(1 << j for j in range(8))


def test_columns_distinct_and_odd():
    every = secded.DATA_COLUMNS + secded.CHECK_COLUMNS
    assert len(set(every)) == 72
    assert all(bin(c).count("1") % 2 == 1 for c in every)


# -----------------------------------------------------------------------------
# Encoding
# -----------------------------------------------------------------------------
def test_encode_matches_parity_check():
    for word in words(1, 300):
        assert secded.encode(word) == parity_check(word), hex(word)


def test_encode_is_linear():
    rng = random.Random(2)
    for _ in range(500):
        a, b = rng.getrandbits(64), rng.getrandbits(64)
        assert secded.encode(a ^ b) == secded.encode(a) ^ secded.encode(b)


def test_zero_word_is_valid():
    assert secded.encode(0) == 0
    assert secded.decode(0, 0) == (secded.CLEAN, 0, 0)


def test_line_layout():
    rng = random.Random(3)
    line = bytes(rng.getrandbits(8) for _ in range(64))
    sector = secded.encode_line(line)
    for w in range(8):
        word = int.from_bytes(line[8 * w:8 * w + 8], "little")
        assert sector[w] == parity_check(word)

    # Bit i of word w is bit i mod 8 of byte 8w + i / 8
    for w, i in ((0, 0), (3, 17), (7, 63), (5, 40)):
        damaged = bytearray(line)
        damaged[8 * w + i // 8] ^= 1 << (i % 8)
        result = secded.decode_line(damaged, sector)
        for other in range(8):
            kind, fixed, value = result[other]
            if other == w:
                assert kind == secded.CORRECTED
                assert value == secded.DATA_COLUMNS[i]
                assert fixed == int.from_bytes(line[8 * w:8 * w + 8], "little")
            else:
                assert kind == secded.CLEAN


# -----------------------------------------------------------------------------
# Decoding
# -----------------------------------------------------------------------------
def test_every_single_bit_error_is_corrected():
    for word in words(4, 20):
        check = secded.encode(word)
        for bit in range(72):
            if bit < 64:
                stored, stored_check = word ^ (1 << bit), check
            else:
                stored, stored_check = word, check ^ (1 << (bit - 64))
            kind, fixed, value = secded.decode(stored, stored_check)
            assert kind == secded.CORRECTED, (hex(word), bit)
            assert fixed == word, (hex(word), bit)
            assert secded.classify(value) == (secded.CORRECTED, bit)


def test_every_double_bit_error_is_detected():
    for word in words(5, 3):
        check = secded.encode(word)
        for first, second in itertools.combinations(range(72), 2):
            stored, stored_check = word, check
            for bit in (first, second):
                if bit < 64:
                    stored ^= 1 << bit
                else:
                    stored_check ^= 1 << (bit - 64)
            kind, fixed, _ = secded.decode(stored, stored_check)
            assert kind == secded.UNCORRECTABLE, (hex(word), first, second)
            assert fixed == stored


def test_poison_is_uncorrectable():
    for word in words(6, 200):
        kind, _, value = secded.decode(word, secded.poison(word))
        assert kind == secded.UNCORRECTABLE
        assert value == 0x03


def test_error_syndrome_matches_decode():
    rng = random.Random(7)
    for _ in range(300):
        word = rng.getrandbits(64)
        data_bits = rng.sample(range(64), rng.randint(0, 2))
        check_bits = rng.sample(range(8), rng.randint(0, 2))
        stored = word
        for bit in data_bits:
            stored ^= 1 << bit
        check = secded.encode(word)
        for bit in check_bits:
            check ^= 1 << bit
        assert secded.syndrome(stored, check) == secded.error_syndrome(
            data_bits, check_bits)
