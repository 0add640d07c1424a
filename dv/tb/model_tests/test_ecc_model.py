# =============================================================================
# test_ecc_model.py : checks of the ECC rules of the reference model
# =============================================================================

import os
import random
import sys

import pytest

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))

from pdm_tb import refmodel, secded  # noqa: E402
from pdm_tb.refmodel import (  # noqa: E402
    BURST_FIXED,
    BURST_INCR,
    CE,
    RESP_DECERR,
    RESP_OKAY,
    RESP_SLVERR,
    UE,
    ModelError,
    RefModel,
)

FULL = 0xFFFF
LINE = 0x0123_4580
CARVE = 0xE000_0000


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
class Bench:
    def __init__(self, row_bits=16, two_ranks=True, bank_xor=False, ecc=True):
        self.model = RefModel(row_bits, two_ranks)
        self.model.configure(row_bits, two_ranks, bank_xor)
        self.model.set_ecc(ecc)
        self.cycle = 0
        self.rng = random.Random(1)

    def tick(self, count=10):
        self.cycle += count
        return self.cycle

    def write(self, address, beats, resp=RESP_OKAY, size=4, burst=BURST_INCR):
        self.model.write_address(0, 1, address, len(beats) - 1, size, burst,
                                 beats, self.tick())
        self.model.write_response(0, 1, resp, self.tick())

    def full(self, address, values):
        self.write(address, [(v, FULL) for v in values])

    def read(self, address, values, resps, size=4, burst=BURST_INCR):
        self.model.read_address(0, 2, address, len(values) - 1, size, burst,
                                self.tick())
        for index, (value, resp) in enumerate(zip(values, resps)):
            self.model.read_beat(0, 2, value, resp, index == len(values) - 1,
                                 self.tick(1))

    def count(self, channel, kind):
        return self.model.ecc_expected(channel)["count"][kind]

    def log(self, channel, kind):
        return self.model.ecc_expected(channel)["log"][kind]


def values(seed):
    rng = random.Random(seed)
    return [rng.getrandbits(128) for _ in range(4)]


def info(word, syndrome, rmw=False):
    return syndrome | (word << 8) | ((1 << 12) if rmw else 0)


def field(address):
    return refmodel.dram_line_field(address)


# -----------------------------------------------------------------------------
# ECC line address
# -----------------------------------------------------------------------------
def test_ecc_line_of_a_data_line():
    # rank 1, bank 2, row 0x1235, column 13, channel 1
    address = refmodel.encode(1, 1, 2, 0x1235, 13)
    channel, key, sector = refmodel.ecc_line(address)
    assert channel == 1
    assert key == (1, 6, 0xE000 | 0x246, (5 << 2) | 1)
    assert sector == 5
    assert refmodel.in_carveout(refmodel.ecc_host_address(address))
    assert not refmodel.in_carveout(address)


@pytest.mark.parametrize("row_bits", [14, 15, 16])
@pytest.mark.parametrize("two_ranks", [False, True])
@pytest.mark.parametrize("bank_xor", [False, True])
def test_ecc_line_round_trip(row_bits, two_ranks, bank_xor):
    rng = random.Random(row_bits * 4 + two_ranks * 2 + bank_xor)
    size = refmodel.device_size(row_bits, two_ranks)
    checked = 0
    while checked < 200:
        address = rng.randrange(size) & ~0x3F
        if refmodel.in_carveout(address, row_bits, two_ranks):
            continue
        checked += 1
        check = refmodel.ecc_host_address(address, row_bits, two_ranks,
                                          bank_xor)
        assert check < size
        assert refmodel.in_carveout(check, row_bits, two_ranks)
        channel, key, sector = refmodel.ecc_line(address, row_bits, two_ranks,
                                                 bank_xor)
        assert refmodel.decode(check, row_bits, two_ranks, bank_xor)[1:] == key
        assert (check >> 6) & 1 == channel
        covered = refmodel.ecc_covered(check, row_bits, two_ranks, bank_xor)
        assert covered[sector] == address
        _, _, bank, _, _ = refmodel.decode(address, row_bits, two_ranks,
                                           bank_xor)
        assert key[1] == bank ^ 4


def test_carveout_rows():
    assert refmodel.in_carveout(0xE000_0000)
    assert not refmodel.in_carveout(0xDFFF_FFC0)
    assert refmodel.in_carveout(0x1C00_0000, row_bits=14, two_ranks=False)
    assert not refmodel.in_carveout(0x1BFF_FFC0, row_bits=14, two_ranks=False)


def test_dram_line_field():
    address = refmodel.encode(0, 1, 5, 0xABCD, 17)
    assert field(address) == 17 | (0xABCD << 5) | (5 << 21) | (1 << 24)


# -----------------------------------------------------------------------------
# Carve-out
# -----------------------------------------------------------------------------
def test_carveout_decerr_with_ecc_on():
    bench = Bench()
    bench.write(CARVE, [(1, FULL)] * 4, resp=RESP_DECERR)
    bench.read(CARVE, [0] * 4, [RESP_DECERR] * 4)
    with pytest.raises(ModelError):
        bench.read(CARVE + 0x40, [0] * 4, [RESP_OKAY] * 4)


def test_carveout_is_memory_with_ecc_off():
    bench = Bench(ecc=False)
    data = values(1)
    bench.full(CARVE, data)
    bench.read(CARVE, data, [RESP_OKAY] * 4)
    with pytest.raises(ModelError):
        bench.write(CARVE + 0x40, [(1, FULL)] * 4, resp=RESP_DECERR)


# -----------------------------------------------------------------------------
# Corrected errors
# -----------------------------------------------------------------------------
def test_single_bit_read_is_corrected_and_counted():
    bench = Bench()
    data = values(2)
    bench.full(LINE, data)
    bench.model.inject(LINE, 3, data_bits=[17])
    bench.model.inject(LINE, 6, check_bits=[2])
    bench.read(LINE, data, [RESP_OKAY] * 4)
    channel = (LINE >> 6) & 1
    assert bench.count(channel, CE) == (2, 2)
    assert bench.count(channel, UE) == (0, 0)
    assert bench.log(channel, CE) == {(field(LINE), info(6, 0x04))}
    assert bench.model.ecc_expected(channel)["irq"][CE]

    # The data is still checked
    wrong = list(data)
    wrong[1] ^= 1
    with pytest.raises(ModelError):
        bench.read(LINE, wrong, [RESP_OKAY] * 4)
    with pytest.raises(ModelError):
        bench.read(LINE, data, [RESP_SLVERR] * 4)


def test_single_bit_counted_on_every_read():
    bench = Bench()
    data = values(3)
    bench.full(LINE, data)
    bench.model.inject(LINE, 0, data_bits=[63])
    for _ in range(3):
        bench.read(LINE, data, [RESP_OKAY] * 4)
    assert bench.count((LINE >> 6) & 1, CE) == (3, 3)


def test_fixed_burst_reads_the_line_per_beat():
    bench = Bench()
    data = values(4)
    bench.full(LINE, data)
    bench.model.inject(LINE, 0, data_bits=[5])
    bench.read(LINE, data[:1] * 4, [RESP_OKAY] * 4, burst=BURST_FIXED)
    assert bench.count((LINE >> 6) & 1, CE) == (4, 4)


# -----------------------------------------------------------------------------
# Uncorrectable errors
# -----------------------------------------------------------------------------
def test_double_bit_read_answers_slverr():
    bench = Bench()
    data = values(5)
    bench.full(LINE, data)
    bench.model.inject(LINE, 4, data_bits=[1, 40])
    bench.read(LINE, [0] * 4, [RESP_SLVERR] * 4)
    channel = (LINE >> 6) & 1
    syndrome = secded.DATA_COLUMNS[1] ^ secded.DATA_COLUMNS[40]
    assert bench.count(channel, UE) == (1, 1)
    assert bench.log(channel, UE) == {(field(LINE), info(4, syndrome))}
    with pytest.raises(ModelError):
        bench.read(LINE, data, [RESP_SLVERR, RESP_SLVERR, RESP_OKAY,
                                RESP_SLVERR])


def test_slverr_only_on_the_damaged_line():
    bench = Bench()
    first, second = values(6), values(7)
    bench.full(LINE, first)
    bench.full(LINE + 0x80, second)
    bench.model.inject(LINE + 0x80, 7, data_bits=[0, 1])

    # Three lines in one burst, the middle one never written
    beats = first + [0] * 4 + second
    bench.read(LINE, beats, [RESP_OKAY] * 8 + [RESP_SLVERR] * 4)
    with pytest.raises(ModelError):
        bench.read(LINE, beats, [RESP_SLVERR] * 12)


def test_partial_write_not_covering_poisons():
    bench = Bench()
    data = values(8)
    bench.full(LINE, data)
    bench.model.inject(LINE, 2, data_bits=[3, 9])
    channel = (LINE >> 6) & 1

    # Bytes 0 to 3 of beat 0 only, word 2 is untouched
    bench.write(LINE, [(0xAABBCCDD, 0x000F)])
    syndrome = secded.DATA_COLUMNS[3] ^ secded.DATA_COLUMNS[9]
    assert bench.count(channel, UE) == (1, 1)
    assert bench.log(channel, UE) == {(field(LINE), info(2, syndrome, True))}
    assert bench.model.word_kind(LINE, 2) == secded.UNCORRECTABLE

    # Later reads answer SLVERR and log the poison syndrome
    bench.read(LINE, [0] * 4, [RESP_SLVERR] * 4)
    assert bench.count(channel, UE) == (2, 2)
    assert bench.log(channel, UE) == {(field(LINE), info(2, 0x03))}

    # A partial write that covers part of word 2 keeps the poison
    bench.write(LINE + 0x10, [(0x1, 0x0001)])
    assert bench.model.word_kind(LINE, 2) == secded.UNCORRECTABLE
    assert bench.log(channel, UE) == {(field(LINE), info(2, 0x03, True))}
    bench.read(LINE, [0] * 4, [RESP_SLVERR] * 4)


def test_partial_write_covering_the_word_repairs_it():
    bench = Bench()
    data = values(9)
    bench.full(LINE, data)
    bench.model.inject(LINE, 3, data_bits=[0, 8])
    channel = (LINE >> 6) & 1

    # Word 3 is bytes 24 to 31, lanes 8 to 15 of beat 1
    new = 0x1122_3344_5566_7788 << 64
    bench.write(LINE + 0x10, [(new, 0xFF00)])
    low, high = bench.count(channel, UE)
    assert (low, high) == (0, 1)
    assert bench.model.word_kind(LINE, 3) == secded.CLEAN
    expect = list(data)
    expect[1] = (data[1] & ((1 << 64) - 1)) | new
    bench.read(LINE, expect, [RESP_OKAY] * 4)


def test_partial_write_corrects_single_bit():
    bench = Bench()
    data = values(10)
    bench.full(LINE, data)
    bench.model.inject(LINE, 5, data_bits=[30])
    channel = (LINE >> 6) & 1
    bench.write(LINE, [(0xFF, 0x0001)])
    assert bench.count(channel, CE) == (1, 1)
    assert bench.log(channel, CE) == {
        (field(LINE), info(5, secded.DATA_COLUMNS[30], True))}
    bench.read(LINE, [(data[0] & ~0xFF) | 0xFF] + data[1:], [RESP_OKAY] * 4)
    assert bench.count(channel, CE) == (1, 1)


def test_full_write_clears_every_error():
    bench = Bench()
    bench.full(LINE, values(11))
    bench.model.inject(LINE, 0, data_bits=[0, 1])
    bench.model.inject(LINE, 7, data_bits=[2])
    data = values(12)
    bench.full(LINE, data)
    bench.read(LINE, data, [RESP_OKAY] * 4)
    channel = (LINE >> 6) & 1
    assert bench.count(channel, CE) == (0, 0)
    assert bench.count(channel, UE) == (0, 0)


def test_ue_counts_saturate():
    bench = Bench()
    bench.full(LINE, values(13))
    bench.model.inject(LINE, 1, data_bits=[4, 5])
    channel = (LINE >> 6) & 1
    bench.model.ecc_count[channel][UE] = [0xFFFE, 0xFFFE]
    bench.read(LINE, [0] * 4, [RESP_SLVERR] * 4)
    bench.read(LINE, [0] * 4, [RESP_SLVERR] * 4)
    assert bench.count(channel, UE) == (0xFFFF, 0xFFFF)


# -----------------------------------------------------------------------------
# Check bytes left stale by ECC-off writes
# -----------------------------------------------------------------------------
def test_ecc_off_write_leaves_the_line_undefined():
    bench = Bench(ecc=False)
    bench.full(LINE, values(14))
    bench.model.set_ecc(True, bench.tick())
    bench.read(LINE, [0] * 4, [RESP_SLVERR] * 4)
    bench.read(LINE, [7] * 4, [RESP_OKAY] * 4)


def test_zeroed_data_and_check_bytes_are_defined():
    bench = Bench(ecc=False)
    bench.full(LINE, values(15))
    bench.full(LINE, [0] * 4)
    check = refmodel.ecc_host_address(LINE)
    bench.full(check, [0] * 4)
    bench.model.set_ecc(True, bench.tick())
    bench.read(LINE, [0] * 4, [RESP_OKAY] * 4)
    with pytest.raises(ModelError):
        bench.read(LINE, [1] * 4, [RESP_OKAY] * 4)


def test_zero_data_without_check_bytes_stays_undefined():
    bench = Bench(ecc=False)
    bench.full(LINE, [0] * 4)
    bench.model.set_ecc(True, bench.tick())
    bench.read(LINE, [3] * 4, [RESP_SLVERR] * 4)


def test_carveout_write_with_ecc_off_taints_the_lines_it_covers():
    bench = Bench(ecc=False)
    check = refmodel.ecc_host_address(LINE)
    bench.full(check, values(16))
    bench.model.set_ecc(True, bench.tick())
    for address in refmodel.ecc_covered(check):
        bench.read(address, [0] * 4, [RESP_SLVERR] * 4)


def open_full_write(bench, address, data, port=1):
    """A full write whose B has not returned yet."""
    bench.model.write_address(port, 1, address, 3, 4, BURST_INCR,
                              [(v, FULL) for v in data], bench.tick())


def read_from(bench, port, address, values, resps):
    bench.model.read_address(port, 2, address, len(values) - 1, 4, BURST_INCR,
                             bench.tick())
    for index, (value, resp) in enumerate(zip(values, resps)):
        bench.model.read_beat(port, 2, value, resp, index == len(values) - 1,
                              bench.tick(1))


def test_read_beside_open_repair_of_a_stale_line():
    bench = Bench(ecc=False)
    old = values(20)
    bench.full(LINE, old)
    bench.model.set_ecc(True, bench.tick())
    new = values(21)
    open_full_write(bench, LINE, new)
    read_from(bench, 3, LINE, old, [RESP_SLVERR] * 4)
    read_from(bench, 3, LINE, new, [RESP_OKAY] * 4)

    # A read accepted in the cycle of B is not yet ordered behind the write
    bench.model.write_response(1, 1, RESP_OKAY, bench.tick())
    bench.model.read_address(3, 2, LINE, 3, 4, BURST_INCR, bench.cycle)
    for index, value in enumerate(old):
        bench.model.read_beat(3, 2, value, RESP_SLVERR, index == 3,
                              bench.tick(1))
    read_from(bench, 3, LINE, new, [RESP_OKAY] * 4)
    with pytest.raises(ModelError):
        read_from(bench, 3, LINE, new, [RESP_SLVERR] * 4)


def test_read_beside_open_repair_of_a_damaged_line():
    bench = Bench()
    bench.full(LINE, values(22))
    bench.model.inject(LINE, 2, data_bits=[3, 9])
    channel = (LINE >> 6) & 1
    open_full_write(bench, LINE, values(23))
    read_from(bench, 3, LINE, [0] * 4, [RESP_SLVERR] * 4)
    assert bench.count(channel, UE) == (0, 1)
    bench.model.write_response(1, 1, RESP_OKAY, bench.tick())
    with pytest.raises(ModelError):
        read_from(bench, 3, LINE, [0] * 4, [RESP_SLVERR] * 4)


def test_read_beside_open_repair_of_a_corrected_line():
    bench = Bench()
    old = values(24)
    bench.full(LINE, old)
    bench.model.inject(LINE, 5, data_bits=[7])
    channel = (LINE >> 6) & 1
    new = values(25)
    open_full_write(bench, LINE, new)
    read_from(bench, 3, LINE, old, [RESP_OKAY] * 4)
    assert bench.count(channel, CE) == (0, 1)
    with pytest.raises(ModelError):
        read_from(bench, 3, LINE, old, [RESP_SLVERR] * 4)


def test_reset_loses_cached_check_bytes():
    bench = Bench()
    bench.full(LINE, values(17))
    bench.model.reset()
    bench.model.set_ecc(True, bench.tick())
    bench.read(LINE, [0] * 4, [RESP_SLVERR] * 4)


def test_ecc_write_forgets_the_carveout_contents():
    bench = Bench(ecc=False)
    check = refmodel.ecc_host_address(LINE)
    bench.full(check, [0] * 4)
    bench.full(LINE, [0] * 4)
    bench.model.set_ecc(True, bench.tick())
    bench.full(LINE, values(18))
    bench.model.set_ecc(False, bench.tick())
    # The carve-out now holds check bytes the host never wrote
    bench.read(check, [0x55] * 4, [RESP_OKAY] * 4)


# -----------------------------------------------------------------------------
# Injection into the device model
# -----------------------------------------------------------------------------
def test_device_flips_agree_with_the_model():
    from pdm_tb import lpddr4x

    device = lpddr4x.Lpddr4xChannel("ch0")
    bench = Bench()
    rng = random.Random(19)
    data = bytes(rng.getrandbits(8) for _ in range(64))
    check = bytes(64)
    data_key = refmodel.decode(LINE)[1:]
    _, check_key, sector = refmodel.ecc_line(LINE)
    device.write_raw(data_key, data)
    stored = bytearray(check)
    stored[8 * sector:8 * sector + 8] = secded.encode_line(data)
    device.write_raw(check_key, bytes(stored))

    cases = [(0, [5], []), (3, [0, 63], []), (6, [], [7]), (7, [12], [1])]
    for word, data_bits, check_bits in cases:
        device.flip_bits(data_key, [64 * word + b for b in data_bits])
        device.flip_bits(check_key, [64 * sector + 8 * word + b
                                     for b in check_bits])
        bench.model.inject(LINE, word, data_bits, check_bits)
    line = device.read_raw(data_key)
    sector_bytes = device.read_raw(check_key)[8 * sector:8 * sector + 8]
    decoded = secded.decode_line(line, sector_bytes)
    for word in range(8):
        assert decoded[word][0] == bench.model.word_kind(LINE, word), word
    assert decoded[0][1] == int.from_bytes(data[0:8], "little")
    assert decoded[6][1] == int.from_bytes(data[48:56], "little")
    with pytest.raises(ValueError):
        device.flip_bits(data_key, [512])
    with pytest.raises(ValueError):
        device.write_raw(data_key, bytes(8))
