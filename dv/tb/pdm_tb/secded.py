# =============================================================================
# secded.py : Hsiao (72,64) codec of the inline ECC
# =============================================================================

from itertools import combinations

WORD_BITS = 64
CHECK_BITS = 8
WORDS_PER_LINE = 8
POISON = 0x03

CLEAN = "clean"
CORRECTED = "corrected"
UNCORRECTABLE = "uncorrectable"


# -----------------------------------------------------------------------------
# Parity-check columns
# -----------------------------------------------------------------------------
def _data_columns():
    columns = []
    for subset in combinations(range(CHECK_BITS), 3):
        value = 0
        for element in subset:
            value |= 1 << element
        columns.append(value)
    for index in range(8):
        columns.append(((0x1F << index) | (0x1F >> (8 - index))) & 0xFF)
    return tuple(columns)


DATA_COLUMNS = _data_columns()
CHECK_COLUMNS = tuple(1 << j for j in range(CHECK_BITS))

# Syndrome of a single flipped bit, data bits 0 to 63 then check bits 64 to 71
SINGLE = {column: index for index, column in
          enumerate(DATA_COLUMNS + CHECK_COLUMNS)}

# Check byte of every value of each data byte, so a word encodes in 8 lookups
_BYTE_TABLE = []
for _lane in range(8):
    _row = []
    for _value in range(256):
        _check = 0
        for _bit in range(8):
            if _value >> _bit & 1:
                _check ^= DATA_COLUMNS[8 * _lane + _bit]
        _row.append(_check)
    _BYTE_TABLE.append(tuple(_row))
_BYTE_TABLE = tuple(_BYTE_TABLE)


# -----------------------------------------------------------------------------
# Word codec
# -----------------------------------------------------------------------------
def encode(word):
    """Check byte of a 64-bit data word."""
    check = 0
    for lane in range(8):
        check ^= _BYTE_TABLE[lane][(word >> (8 * lane)) & 0xFF]
    return check


def encode_bytes(data):
    """Check byte of eight data bytes, byte 0 holding bits 7:0."""
    return encode(int.from_bytes(bytes(data), "little"))


def syndrome(word, check):
    return encode(word) ^ check


def classify(value):
    """Kind of a syndrome and the bit it names (data 0-63, check 64-71)."""
    if value == 0:
        return CLEAN, None
    if value in SINGLE:
        return CORRECTED, SINGLE[value]
    return UNCORRECTABLE, None


def decode(word, check):
    """(kind, corrected word, syndrome) of a stored word and check byte."""
    value = syndrome(word, check)
    kind, bit = classify(value)
    if kind == CORRECTED and bit < WORD_BITS:
        word ^= 1 << bit
    return kind, word, value


def poison(word):
    return encode(word) ^ POISON


def error_syndrome(data_bits=(), check_bits=()):
    """Syndrome left by flipping the given data and check bits of a word."""
    value = 0
    for bit in data_bits:
        value ^= DATA_COLUMNS[bit]
    for bit in check_bits:
        value ^= CHECK_COLUMNS[bit]
    return value


# -----------------------------------------------------------------------------
# Line helpers
# -----------------------------------------------------------------------------
def line_words(line):
    """Eight data words of a 64-byte line, word w holding bytes 8w to 8w+7."""
    line = bytes(line)
    return [int.from_bytes(line[8 * w:8 * w + 8], "little")
            for w in range(WORDS_PER_LINE)]


def encode_line(line):
    """Sector of eight check bytes of a 64-byte line."""
    return bytes(encode(word) for word in line_words(line))


def decode_line(line, sector):
    """Per-word (kind, corrected word, syndrome) of a line and its sector."""
    return [decode(word, check)
            for word, check in zip(line_words(line), bytes(sector))]


__all__ = ["DATA_COLUMNS", "CHECK_COLUMNS", "POISON", "CLEAN", "CORRECTED",
           "UNCORRECTABLE", "encode", "encode_bytes", "syndrome", "classify",
           "decode", "poison", "error_syndrome", "line_words", "encode_line",
           "decode_line"]
