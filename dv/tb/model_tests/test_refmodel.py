# =============================================================================
# test_refmodel.py : unit tests of the transaction reference model
# =============================================================================

import itertools
import os
import random
import sys

import pytest

sys.path.insert(0, os.path.join(os.path.dirname(__file__), ".."))

from pdm_tb import refmodel  # noqa: E402
from pdm_tb.refmodel import (  # noqa: E402
    BURST_FIXED,
    BURST_INCR,
    BURST_WRAP,
    RESP_DECERR,
    RESP_OKAY,
    ModelError,
    RefModel,
)

FULL = 0xFFFF


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
def pattern(seed, count=4):
    return [int.from_bytes(bytes((seed + 7 * i + j) & 0xFF for j in range(16)),
                           "little") for i in range(count)]


def full_line_write(model, port, awid, address, values, start, end=None):
    beats = [(v, FULL) for v in values]
    model.write_address(port, awid, address, len(values) - 1, 4, BURST_INCR,
                        beats, start)
    if end is not None:
        model.write_response(port, awid, RESP_OKAY, end)


def read_line(model, port, arid, address, values, start, beat_cycle,
              resp=RESP_OKAY):
    model.read_address(port, arid, address, len(values) - 1, 4, BURST_INCR,
                       start)
    for index, value in enumerate(values):
        model.read_beat(port, arid, value, resp, index == len(values) - 1,
                        beat_cycle + index)


def mix(first, second, beat_from_second):
    return first[:beat_from_second] + second[beat_from_second:]


# -----------------------------------------------------------------------------
# Address sequences
# -----------------------------------------------------------------------------
def test_incr_unaligned_narrow():
    beats = refmodel.beat_lanes(0x1003, 3, 2, BURST_INCR)
    assert beats[0] == [0x1003]
    assert beats[1] == [0x1004, 0x1005, 0x1006, 0x1007]
    assert beats[3] == [0x100C, 0x100D, 0x100E, 0x100F]


def test_wrap_sequence():
    beats = refmodel.beat_lanes(0x30, 3, 4, BURST_WRAP)
    assert [b[0] for b in beats] == [0x30, 0x00, 0x10, 0x20]
    pieces = refmodel.line_pieces(0x20, 15, 4, BURST_WRAP)
    assert [p[0] for p in pieces] == [0, 1, 2, 3, 0]


def test_fixed_pieces_per_beat():
    pieces = refmodel.line_pieces(0x40, 2, 4, BURST_FIXED)
    assert len(pieces) == 3
    assert all(p[0] == 1 for p in pieces)


def test_illegal_bursts():
    with pytest.raises(ValueError):
        refmodel.check_burst_legal(0xFF0, 1, 4, BURST_INCR)
    with pytest.raises(ValueError):
        refmodel.check_burst_legal(0x0, 2, 4, BURST_WRAP)
    with pytest.raises(ValueError):
        refmodel.check_burst_legal(0x0, 16, 4, BURST_FIXED)


def test_decode_encode_round_trip():
    rng = random.Random(3)
    for _ in range(200):
        fields = (rng.randrange(2), rng.randrange(2), rng.randrange(8),
                  rng.randrange(1 << 16), rng.randrange(32))
        for xor in (False, True):
            address = refmodel.encode(*fields, bank_xor=xor)
            assert refmodel.decode(address, bank_xor=xor) == fields


# -----------------------------------------------------------------------------
# Ordering
# -----------------------------------------------------------------------------
def test_read_after_b_is_exact():
    model = RefModel()
    data = pattern(1)
    full_line_write(model, 0, 1, 0x1000, data, 10, 20)
    read_line(model, 1, 2, 0x1000, data, 21, 40)
    with pytest.raises(ModelError):
        read_line(model, 1, 2, 0x1000, pattern(9), 50, 60)


def test_read_before_b_sees_old_or_new_never_mix():
    old, new = pattern(1), pattern(2)
    for observed, legal in ((old, True), (new, True), (mix(old, new, 2), False)):
        model = RefModel()
        full_line_write(model, 0, 1, 0x2000, old, 0, 5)
        full_line_write(model, 0, 1, 0x2000, new, 10)
        if legal:
            read_line(model, 2, 3, 0x2000, observed, 12, 15)
        else:
            with pytest.raises(ModelError):
                read_line(model, 2, 3, 0x2000, observed, 12, 15)


def test_write_accepted_after_read_data_is_not_seen():
    model = RefModel()
    old, new = pattern(1), pattern(2)
    full_line_write(model, 0, 1, 0x2000, old, 0, 5)
    model.read_address(1, 0, 0x2000, 3, 4, BURST_INCR, 10)
    for index in range(4):
        model.read_beat(1, 0, old[index], RESP_OKAY, index == 3, 20 + index)
    full_line_write(model, 0, 1, 0x2000, new, 30, 35)
    model.read_address(1, 0, 0x2000, 3, 4, BURST_INCR, 11)
    with pytest.raises(ModelError):
        for index in range(4):
            model.read_beat(1, 0, new[index], RESP_OKAY, index == 3, 25 + index)


def test_overlapping_writes_from_two_ports_either_order():
    first, second = pattern(3), pattern(4)
    for observed, legal in ((first, True), (second, True),
                            (mix(first, second, 1), False)):
        model = RefModel()
        full_line_write(model, 0, 1, 0x4000, first, 10)
        full_line_write(model, 1, 1, 0x4000, second, 11)
        model.write_response(0, 1, RESP_OKAY, 20)
        model.write_response(1, 1, RESP_OKAY, 21)
        if legal:
            read_line(model, 2, 0, 0x4000, observed, 30, 40)
        else:
            with pytest.raises(ModelError):
                read_line(model, 2, 0, 0x4000, observed, 30, 40)


def test_observed_order_is_kept():
    first, second = pattern(3), pattern(4)
    model = RefModel()
    full_line_write(model, 0, 1, 0x4000, first, 10)
    full_line_write(model, 1, 1, 0x4000, second, 11)
    model.write_response(0, 1, RESP_OKAY, 20)
    model.write_response(1, 1, RESP_OKAY, 21)
    read_line(model, 2, 0, 0x4000, first, 30, 40)
    with pytest.raises(ModelError):
        read_line(model, 3, 0, 0x4000, second, 50, 60)


def test_same_port_later_aw_wins():
    model = RefModel()
    first, second = pattern(5), pattern(6)
    full_line_write(model, 0, 1, 0x8000, first, 10)
    full_line_write(model, 0, 2, 0x8000, second, 11)
    model.write_response(0, 1, RESP_OKAY, 30)
    model.write_response(0, 2, RESP_OKAY, 31)
    with pytest.raises(ModelError):
        read_line(model, 1, 0, 0x8000, first, 40, 50)
    model = RefModel()
    full_line_write(model, 0, 1, 0x8000, first, 10)
    full_line_write(model, 0, 2, 0x8000, second, 11)
    model.write_response(0, 1, RESP_OKAY, 30)
    model.write_response(0, 2, RESP_OKAY, 31)
    read_line(model, 1, 0, 0x8000, second, 40, 50)


def test_partial_writes_to_different_bytes_both_land():
    model = RefModel()
    base = pattern(7)
    full_line_write(model, 0, 1, 0x100, base, 0, 5)
    low = 0x11
    high = 0x22 << 120
    model.write_address(1, 0, 0x100, 0, 4, BURST_INCR, [(low, 0x0001)], 10)
    model.write_address(2, 0, 0x100, 0, 4, BURST_INCR, [(high, 0x8000)], 10)
    model.write_response(1, 0, RESP_OKAY, 20)
    model.write_response(2, 0, RESP_OKAY, 20)
    beat = (base[0] & ~0xFF & ~(0xFF << 120)) | low | high
    expect = [beat] + base[1:]
    read_line(model, 3, 0, 0x100, expect, 30, 40)
    model.read_address(3, 0, 0x100, 3, 4, BURST_INCR, 50)
    with pytest.raises(ModelError):
        for index, value in enumerate(base):
            model.read_beat(3, 0, value, RESP_OKAY, index == 3, 60 + index)


def test_unwritten_bytes_are_undefined():
    model = RefModel()
    model.write_address(0, 0, 0x200, 0, 0, BURST_INCR, [(0xAB, 0x0001)], 0)
    model.write_response(0, 0, RESP_OKAY, 5)
    rng = random.Random(1)
    for attempt in range(3):
        junk = rng.getrandbits(128) & ~0xFF
        model.read_address(1, 0, 0x200, 0, 4, BURST_INCR, 10 + 10 * attempt)
        model.read_beat(1, 0, junk | 0xAB, RESP_OKAY, True, 15 + 10 * attempt)
    model.read_address(1, 0, 0x200, 0, 4, BURST_INCR, 100)
    with pytest.raises(ModelError):
        model.read_beat(1, 0, 0xAC, RESP_OKAY, True, 110)


def test_zero_strobe_line_is_not_a_write():
    model = RefModel()
    data = pattern(8)
    full_line_write(model, 0, 1, 0x300, data, 0, 5)
    beats = [(v, 0) for v in pattern(9)]
    model.write_address(1, 0, 0x300, 3, 4, BURST_INCR, beats, 10)
    model.write_response(1, 0, RESP_OKAY, 20)
    read_line(model, 2, 0, 0x300, data, 30, 40)


def test_fixed_write_last_beat_wins():
    model = RefModel()
    values = pattern(10, 3)
    beats = [(v, FULL) for v in values]
    model.write_address(0, 0, 0x400, 2, 4, BURST_FIXED, beats, 0)
    model.write_response(0, 0, RESP_OKAY, 10)
    model.read_address(1, 0, 0x400, 0, 4, BURST_INCR, 20)
    model.read_beat(1, 0, values[2], RESP_OKAY, True, 30)
    model.read_address(1, 0, 0x400, 0, 4, BURST_INCR, 40)
    with pytest.raises(ModelError):
        model.read_beat(1, 0, values[0], RESP_OKAY, True, 50)


def test_rmw_line_atomic_against_full_write():
    model = RefModel()
    base = pattern(11)
    full_line_write(model, 0, 0, 0x500, base, 0, 5)
    narrow = 0x5A
    model.write_address(1, 0, 0x500, 0, 0, BURST_INCR, [(narrow, 0x0001)], 10)
    other = pattern(12)
    full_line_write(model, 2, 0, 0x500, other, 10)
    model.write_response(1, 0, RESP_OKAY, 20)
    model.write_response(2, 0, RESP_OKAY, 20)
    partial_on_top = [(other[0] & ~0xFF) | narrow] + other[1:]
    read_line(model, 3, 0, 0x500, partial_on_top, 30, 40)
    model = RefModel()
    full_line_write(model, 0, 0, 0x500, base, 0, 5)
    model.write_address(1, 0, 0x500, 0, 0, BURST_INCR, [(narrow, 0x0001)], 10)
    full_line_write(model, 2, 0, 0x500, other, 10)
    model.write_response(1, 0, RESP_OKAY, 20)
    model.write_response(2, 0, RESP_OKAY, 20)
    lost_update = [(base[0] & ~0xFF) | narrow] + other[1:]
    with pytest.raises(ModelError):
        read_line(model, 3, 0, 0x500, lost_update, 30, 40)


def test_compaction_keeps_outstanding_read_window():
    model = RefModel()
    old, new = pattern(13), pattern(14)
    full_line_write(model, 0, 0, 0x600, old, 0, 5)
    model.read_address(1, 0, 0x600, 3, 4, BURST_INCR, 8)
    full_line_write(model, 2, 0, 0x600, new, 9, 12)
    read_line(model, 3, 0, 0x600, new, 20, 30)
    for index, value in enumerate(old):
        model.read_beat(1, 0, value, RESP_OKAY, index == 3, 40 + index)


# -----------------------------------------------------------------------------
# Responses
# -----------------------------------------------------------------------------
def test_b_in_aw_order():
    model = RefModel()
    full_line_write(model, 0, 1, 0x0, pattern(1), 0)
    full_line_write(model, 0, 2, 0x40, pattern(2), 1)
    with pytest.raises(ModelError):
        model.write_response(0, 2, RESP_OKAY, 10)


def test_r_same_id_order_and_no_interleave():
    model = RefModel()
    model.read_address(0, 1, 0x0, 1, 4, BURST_INCR, 0)
    model.read_address(0, 1, 0x40, 1, 4, BURST_INCR, 1)
    model.read_address(0, 2, 0x80, 1, 4, BURST_INCR, 2)
    model.read_beat(0, 2, 0, RESP_OKAY, False, 10)
    with pytest.raises(ModelError):
        model.read_beat(0, 1, 0, RESP_OKAY, False, 11)
    model = RefModel()
    model.read_address(0, 1, 0x0, 0, 4, BURST_INCR, 0)
    with pytest.raises(ModelError):
        model.read_beat(0, 1, 0, RESP_OKAY, False, 10)


def test_read_id_order_uses_address():
    model = RefModel()
    first, second = pattern(20), pattern(21)
    full_line_write(model, 0, 0, 0x1000, first, 0, 5)
    full_line_write(model, 0, 0, 0x2000, second, 6, 10)
    model.read_address(1, 4, 0x1000, 3, 4, BURST_INCR, 20)
    model.read_address(1, 4, 0x2000, 3, 4, BURST_INCR, 21)
    with pytest.raises(ModelError):
        for index, value in enumerate(second):
            model.read_beat(1, 4, value, RESP_OKAY, index == 3, 30 + index)


def test_decerr_above_device_size():
    model = RefModel(row_bits=14, two_ranks=False)
    top = refmodel.device_size(14, False)
    assert top == 0x2000_0000
    beats = [(i, FULL) for i in range(8)]
    model.write_address(0, 3, top + 0x1000, 7, 4, BURST_INCR, beats, 0)
    with pytest.raises(ModelError):
        model.write_response(0, 3, RESP_OKAY, 10)
    model = RefModel(row_bits=14, two_ranks=False)
    full_line_write(model, 0, 2, 0x1000, pattern(30), 0, 4)
    model.write_address(0, 3, top + 0x1000, 7, 4, BURST_INCR, beats, 5)
    model.write_response(0, 3, RESP_DECERR, 10)
    assert len(model.decerr_log) == 2
    read_line(model, 1, 0, 0x1000, pattern(30), 20, 30)
    model.read_address(1, 0, top, 3, 4, BURST_INCR, 40)
    model.read_beat(1, 0, 0, RESP_DECERR, False, 50)
    with pytest.raises(ModelError):
        model.read_beat(1, 0, 0, RESP_OKAY, False, 51)
    assert model.decerr_log[-1][0] == top


def test_exclusive_is_okay():
    model = RefModel()
    model.write_address(0, 1, 0x0, 0, 4, BURST_INCR, [(5, FULL)], 0, lock=1)
    with pytest.raises(ModelError):
        model.write_response(0, 1, 1, 10)


# -----------------------------------------------------------------------------
# Random cross-check against a serial memory
# -----------------------------------------------------------------------------
def test_random_serial_agrees():
    rng = random.Random(42)
    model = RefModel()
    memory = {}
    cycle = 0
    for _ in range(400):
        cycle += 3
        port = rng.randrange(4)
        line = rng.randrange(8) * 64
        if rng.random() < 0.5:
            values = [rng.getrandbits(128) for _ in range(4)]
            strobes = [rng.choice((FULL, rng.getrandbits(16))) for _ in range(4)]
            beats = list(zip(values, strobes))
            model.write_address(port, 0, line, 3, 4, BURST_INCR, beats, cycle)
            for index, (value, strobe) in enumerate(beats):
                for lane in range(16):
                    if (strobe >> lane) & 1:
                        memory[line + 16 * index + lane] = (value >> (8 * lane)) & 0xFF
            model.write_response(port, 0, RESP_OKAY, cycle + 1)
        else:
            model.read_address(port, 0, line, 3, 4, BURST_INCR, cycle)
            for index in range(4):
                value = 0
                for lane in range(16):
                    value |= memory.get(line + 16 * index + lane, 0) << (8 * lane)
                model.read_beat(port, 0, value, RESP_OKAY, index == 3,
                                cycle + 1 + index)
            cycle += 4
    assert model.idle()


# -----------------------------------------------------------------------------
# Exhaustive cross-check of one read against every legal order
# -----------------------------------------------------------------------------
def brute_force(writes, low, high):
    """Every value of bytes 0 to 3 that a read in [low, high] may return."""
    outcomes = set()
    items = list(range(len(writes))) + ["read"]

    def forced(x, y):
        if x == "read":
            return writes[y]["start"] > high
        if y == "read":
            return writes[x]["end"] < low
        first, second = writes[x], writes[y]
        if first["end"] < second["start"]:
            return True
        return (first["port"] == second["port"] and first["start"] < second["start"]
                and first["mask"] & second["mask"] != 0)

    for order in itertools.permutations(items):
        position = {item: index for index, item in enumerate(order)}
        if any(forced(x, y) and position[x] > position[y]
               for x in items for y in items if x != y):
            continue
        state = [None] * 4
        for item in order:
            if item == "read":
                break
            for byte in range(4):
                if writes[item]["mask"] >> byte & 1:
                    state[byte] = writes[item]["data"][byte]
        outcomes.add(tuple(state))
    return outcomes


def test_exhaustive_single_read():
    rng = random.Random(9)
    for scenario in range(250):
        count = rng.randint(2, 5)
        writes = []
        last = {}
        for index in range(count):
            port = rng.randrange(3)
            start = max(rng.randrange(30), last.get(port, (-1, -1))[0] + 1)
            end = max(start + rng.randint(0, 10), last.get(port, (-1, -1))[1] + 1)
            last[port] = (start, end)
            mask = rng.randint(1, 15)
            data = [rng.randrange(1, 4) * 16 + index for _ in range(4)]
            writes.append({"port": port, "start": start, "end": end,
                           "mask": mask, "data": data})
        low = rng.randrange(40)
        high = low + rng.randint(0, 12)
        legal = brute_force(writes, low, high)
        candidates = set(legal)
        for _ in range(6):
            candidates.add(tuple(rng.choice([0] + [w["data"][b] for w in writes])
                                 for b in range(4)))
        for observed in candidates:
            observed = tuple(0 if item is None else item for item in observed)
            model = RefModel()
            events = []
            for index, w in enumerate(writes):
                events.append((w["start"], 0, "aw", index))
                events.append((w["end"], 1, "b", index))
            events.append((low, 2, "ar", None))
            events.append((high, 3, "r", None))
            events.sort(key=lambda e: (e[0], e[1]))
            value = 0
            for byte, item in enumerate(observed):
                value |= item << (8 * byte)
            accepted = True
            try:
                for cycle, _, kind, index in events:
                    if kind == "aw":
                        w = writes[index]
                        beat = sum(d << (8 * b) for b, d in enumerate(w["data"]))
                        model.write_address(w["port"], 0, 0x0, 0, 4, BURST_INCR,
                                            [(beat, w["mask"])], cycle)
                    elif kind == "b":
                        model.write_response(writes[index]["port"], 0, RESP_OKAY,
                                             cycle)
                    elif kind == "ar":
                        model.read_address(3, 0, 0x0, 0, 4, BURST_INCR, cycle)
                    else:
                        model.read_beat(3, 0, value, RESP_OKAY, True, cycle)
            except ModelError:
                accepted = False
            expect = any(all(want is None or want == got
                             for want, got in zip(option, observed))
                         for option in legal)
            assert accepted == expect, (
                f"scenario {scenario}: writes {writes} read [{low}, {high}] "
                f"observed {observed}: model {'accepts' if accepted else 'rejects'}")


def test_heavy_overlap_falls_back_per_byte_then_settles():
    rng = random.Random(4)
    model = RefModel()
    cycle = 0
    for step in range(40):
        for port in range(4):
            beats = [(rng.getrandbits(128), rng.getrandbits(16)) for _ in range(4)]
            model.write_address(port, 0, 0x0, 3, 4, BURST_INCR, beats, cycle + port)
        cycle += 2
        if step >= 3:
            for port in range(4):
                model.write_response(port, 0, RESP_OKAY, cycle + 40)
    for port in range(4):
        for _ in range(3):
            model.write_response(port, 0, RESP_OKAY, cycle + 41)
    model.read_address(0, 0, 0x0, 3, 4, BURST_INCR, cycle + 50)
    with pytest.raises(ModelError):
        for index in range(4):
            model.read_beat(0, 0, 0x0101_0101_0101_0101_0101_0101_0101_0101,
                            RESP_OKAY, index == 3, cycle + 60 + index)
    assert model.lines[0].loose is not None
    assert model.stats["bytes_only_checks"] >= 1


def test_loose_line_settles_on_full_read():
    model = RefModel()
    full_line_write(model, 1, 0, 0x0, [0] * 4, 0, 2)
    line = model._line(0)
    line.compact(5)
    line._loosen()
    other = refmodel.LineWrite(99, 2, 1, 3, 1, [0x11] * 64)
    other.end = 4
    line.loose[0].append(other)
    values = [0x22] + [0] * 63
    beats = [int.from_bytes(bytes(values[16 * i:16 * i + 16]), "little")
             for i in range(4)]
    with pytest.raises(ModelError):
        read_line(model, 0, 0, 0x0, beats, 10, 20)
    model = RefModel()
    full_line_write(model, 1, 0, 0x0, [0] * 4, 0, 2)
    line = model._line(0)
    line.compact(5)
    line._loosen()
    line.loose[0].append(other)
    values = [0x11] + [0] * 63
    beats = [int.from_bytes(bytes(values[16 * i:16 * i + 16]), "little")
             for i in range(4)]
    read_line(model, 0, 0, 0x0, beats, 10, 20)
    assert line.loose is None
    with pytest.raises(ModelError):
        read_line(model, 0, 0, 0x0, [0x22] + beats[1:], 30, 40)
