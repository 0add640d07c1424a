# =============================================================================
# dfi_model.py : reference (72,64) SECDED code of the inline ECC
# =============================================================================

from itertools import combinations

POISON = 0x03
WORD_MASK = (1 << 64) - 1


def _columns():
    # Data 0 to 55 are the 3-element subsets of the check bits in
    # lexicographic order, data 56 to 63 are 0x1F rotated left by i - 56.
    columns = [sum(1 << k for k in subset) for subset in combinations(range(8), 3)]
    for shift in range(8):
        columns.append(((0x1F << shift) | (0x1F >> (8 - shift))) & 0xFF)
    assert len(columns) == 64 and len(set(columns)) == 64
    return columns


DATA_COLUMNS = _columns()
CHECK_COLUMNS = [1 << j for j in range(8)]


def encode(word):
    check = 0
    for bit, column in enumerate(DATA_COLUMNS):
        if (word >> bit) & 1:
            check ^= column
    return check


def decode(word, check):
    """Return (data, kind, syndrome) with kind 'ok', 'ce' or 'ue'."""
    syndrome = encode(word) ^ check
    if syndrome == 0:
        return word, "ok", 0
    if syndrome in DATA_COLUMNS:
        return word ^ (1 << DATA_COLUMNS.index(syndrome)), "ce", syndrome
    if syndrome in CHECK_COLUMNS:
        return word, "ce", syndrome
    return word, "ue", syndrome


def words_of(line):
    return [(line >> (64 * w)) & WORD_MASK for w in range(8)]


def line_of(words):
    return sum((w & WORD_MASK) << (64 * i) for i, w in enumerate(words))


def line_check(line):
    return sum(encode(word) << (8 * w) for w, word in enumerate(words_of(line)))
