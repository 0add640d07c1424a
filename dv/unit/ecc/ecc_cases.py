# =============================================================================
# ecc_cases.py : cocotb cases of the ECC line cache
# =============================================================================

import cocotb

from ecc_env import EccEnv
from ecc_model import (KIND_READ, KIND_RMW, KIND_SCRUB, KIND_WRITE, LINES, QUEUE, ROWS_14, ROWS_15, ROWS_16,
                       SECTORS, ecc_address)


FORWARD_ATTEMPTS = 40

# Random traffic spreads over seven lines for every four the cache holds
RANDOM_TAGS = LINES * 7 // 4


def request(env, kind, tag, sector):
    rank, bank, row, col_high = tag
    return env.make_request(kind, rank, bank, row, (col_high << 3) | sector)


def decisions(env, start=0):
    return [entry for entry in env.log[start:] if entry["request"] is not None]


async def settle(env, limit=20_000):
    await env.run_until(env.quiet, limit)


async def flush(env, limit=20_000):
    await settle(env, limit)
    env.flush_req = 1
    await env.run_until(lambda: env.model.flush_done and not env.wbs, limit)
    env.flush_req = 0
    await env.run(3)
    assert not env.model.flush_done, "flush done still high after the request dropped"


def check_memory(env):
    wrong = [(addr, sector) for (addr, sector), value in env.truth.items()
             if env.dram_line(addr)[sector] != value]
    assert not wrong, f"{len(wrong)} carve-out sectors differ after the flush, first {wrong[0]}"


# -----------------------------------------------------------------------------
# Hit, miss, fill and wait decisions
# -----------------------------------------------------------------------------
@cocotb.test()
async def hit_miss_fill_wait(dut):
    env = EccEnv(dut, seed=11, fill_latency=(20, 20))
    await env.start()
    await env.run(4)
    tags = env.random_tags(2)
    env.script = [request(env, KIND_READ, tags[0], 1), request(env, KIND_READ, tags[0], 2),
                  request(env, KIND_WRITE, tags[0], 3)]
    await settle(env)
    first = decisions(env)
    assert [entry["ecc_adm_fill"] for entry in first] == [1, 0, 0], first
    assert [entry["ecc_adm_wait"] for entry in first] == [0, 1, 0], first
    assert first[1]["ecc_adm_line"] == first[0]["ecc_adm_line"] == first[2]["ecc_adm_line"]

    mark = len(env.log)
    env.script = [request(env, KIND_READ, tags[0], 2), request(env, KIND_RMW, tags[1], 0),
                  request(env, KIND_READ, tags[0], 3)]
    await settle(env)
    second = decisions(env, mark)
    assert [entry["ecc_adm_fill"] for entry in second] == [0, 1, 0], second
    assert [entry["ecc_adm_wait"] for entry in second] == [0, 0, 0], second
    assert second[1]["ecc_adm_line"] != second[0]["ecc_adm_line"]
    assert env.checked_reads >= 4, env.checked_reads


# -----------------------------------------------------------------------------
# DR-3: a full write allocates without a fill
# -----------------------------------------------------------------------------
@cocotb.test()
async def dr3_full_write(dut):
    env = EccEnv(dut, seed=12, fill_latency=(2, 2))
    await env.start()
    await env.run(4)
    tags = env.random_tags(2)

    # Written sector already in the cache when the fill arrives
    env.script = [request(env, KIND_WRITE, tags[0], 2)]
    await settle(env)
    env.script = [request(env, KIND_READ, tags[0], 5)]
    await settle(env)
    env.script = [request(env, KIND_READ, tags[0], 2)]
    await settle(env)
    log = decisions(env)
    assert [(entry["ecc_adm_fill"], entry["ecc_adm_wb"]) for entry in log] == [(0, 0), (1, 0), (0, 0)], log

    # Fill in flight while the write lands
    env.fill_latency = (30, 30)
    env.script = [request(env, KIND_WRITE, tags[1], 2), request(env, KIND_READ, tags[1], 5),
                  request(env, KIND_READ, tags[1], 2)]
    await settle(env)
    log = decisions(env)[3:]
    assert [entry["ecc_adm_fill"] for entry in log] == [0, 1, 0], log
    assert env.model.coverage.get("fill_sector_kept", 0) >= 2, env.model.coverage
    assert env.checked_reads >= 4, (env.checked_reads, env.skipped_reads, env.log)
    await flush(env)
    check_memory(env)


# -----------------------------------------------------------------------------
# Pins and room
# -----------------------------------------------------------------------------
@cocotb.test()
async def pins_and_room(dut):
    env = EccEnv(dut, seed=13)
    # The scheduler's 24 host entries pin fewer lines than the cache holds, so
    # the stand-in takes more host lines here to run the cache out of room.
    env.host_entries = LINES + 4
    await env.start()
    await env.run(4)
    tags = env.random_tags(LINES + 4)
    env.issue_enabled = False
    env.script = [request(env, KIND_WRITE, tags[0], sector) for sector in range(4)]
    env.script += [request(env, KIND_WRITE, tag, 0) for tag in tags[1:]]
    await env.run(LINES + 44)
    log = decisions(env)
    lines = [entry["ecc_adm_line"] for entry in log]
    assert len(set(lines[:4])) == 1, lines
    assert len(set(lines[4:])) == len(lines[4:]) and lines[0] not in lines[4:], lines
    assert env.model.room is False and dut.ecc_room.value == 0
    assert len(set(lines)) in (LINES - 1, LINES), f"{len(set(lines))} cache lines pinned"
    assert env.script, "admission went on without room"
    env.issue_enabled = True
    await settle(env)
    assert dut.ecc_room.value == 1
    assert not env.script
    await flush(env)
    check_memory(env)


# -----------------------------------------------------------------------------
# DR-7: sector writes meeting fill beats
# -----------------------------------------------------------------------------
@cocotb.test()
async def dr7_fill_collision(dut):
    env = EccEnv(dut, seed=14, fill_latency=(4, 4), fill_gap=0.0)
    await env.start()
    await env.run(4)

    # A fill RD, then a WR whose sector write meets the fill beats on bank 0,
    # then a RD of that sector while the write still waits in the queue. With
    # the shorter latency the queued write drains in the cycle of the RD.
    env.oldest_first = True
    pairs = env.random_tags(4)
    for latency, tags in ((4, pairs[:2]), (3, pairs[2:])):
        env.fill_latency = (latency, latency)
        mark = len(env.log)
        before = dict(env.model.coverage)
        env.script = [request(env, KIND_READ, tags[0], 1), request(env, KIND_WRITE, tags[1], 0)]
        await env.run_until(lambda: env.wr_next is not None, 200)
        await env.run(1)
        env.script = [request(env, KIND_READ, tags[1], 0)]
        await settle(env)
        assert [entry["ecc_adm_fill"] for entry in decisions(env, mark)] == [1, 0, 0], decisions(env, mark)
        for name in ("fill_collision", "forwarded_read"):
            assert env.model.coverage.get(name, 0) > before.get(name, 0), (latency, name)
    assert env.checked_reads >= 4

    # Random traffic at full fill rate
    env.oldest_first = False
    env.fill_latency = (3, 5)
    env.traffic = {"rate": 0.6, "tags": env.random_tags(LINES + 4), "sectors": [0, 2], "mix": [40, 40, 20]}
    await env.run(6000)
    env.traffic = None
    await flush(env)
    check_memory(env)
    coverage = env.model.coverage
    dut._log.info(f"coverage {coverage}")
    assert coverage.get("fill_collision", 0) > 0, coverage
    assert coverage.get("queued_write", 0) > 0, coverage


@cocotb.test()
async def forward_younger_queued_write(dut):
    """Two fills back to back keep both cache banks busy for eight cycles, so
    two sector writes can wait in the queue together and a RD of the younger
    one takes its bytes from the second queue slot. The accept order is
    random, so the sequence is repeated with new lines until it has formed."""
    env = EccEnv(dut, seed=21, fill_latency=(8, 8), fill_gap=0.0)
    await env.start()
    await env.run(4)
    attempts = 0
    while env.model.coverage.get("forwarded_read_younger", 0) == 0:
        attempts += 1
        assert attempts <= FORWARD_ATTEMPTS, env.model.coverage
        tags = env.random_tags(3)
        env.script = [request(env, KIND_READ, tags[0], 0), request(env, KIND_READ, tags[1], 0),
                      request(env, KIND_WRITE, tags[2], 0), request(env, KIND_WRITE, tags[2], 1)]
        for _ in range(2):
            await env.run_until(lambda: env.wr_next is not None, 200)
            younger = env.wr_next[0]
            await env.run(1)
        env.script = [request(env, KIND_READ, younger.tag, younger.sector)]
        await settle(env)
        await flush(env)
    dut._log.info(f"forwarded from the younger queued write after {attempts} attempts, "
                  f"coverage {env.model.coverage}")
    assert env.model.coverage.get("queued_write", 0) >= 2, env.model.coverage
    check_memory(env)


@cocotb.test()
async def fill_burst_writes(dut):
    """Fills back to back write both cache banks in every cycle while WRs to
    both banks issue, so the sector-write queue fills and the WR hold must
    keep every sector write. The scripted rounds accept a command in every
    cycle, which fills the last queue slot behind the hold, and write sector
    0 twice before reading it, so the read must take the younger of two
    queued writes of one sector."""
    env = EccEnv(dut, seed=41, fill_latency=(6, 6), spacing=1, fill_gap=0.0)
    await env.start()
    await env.run(4)
    tags = env.random_tags(LINES + 24)
    writes = tags[:4]
    reads = tags[4:]

    # Rounds of six read misses, then writes to both banks during their fills
    for round_index in range(8):
        fresh = reads[6 * round_index:6 * round_index + 6]
        env.script = [request(env, KIND_READ, tag, round_index % SECTORS) for tag in fresh]
        await env.run(10)
        target = writes[round_index % len(writes)]
        env.script = [request(env, KIND_WRITE, target, 0), request(env, KIND_WRITE, target, 0)]
        await env.run(6)
        # Admitted once sector 0 is valid, so the read needs no fill
        env.script = [request(env, KIND_READ, target, 0)]
        env.script += [request(env, KIND_WRITE, target, sector) for sector in range(1, SECTORS)]
        await settle(env)
    scripted = dict(env.model.coverage)

    # Random reads and writes over more lines than the cache holds
    env.spacing = 2
    env.traffic = {"rate": 0.8, "tags": tags, "mix": [50, 50]}
    await env.run(6000)
    env.traffic = None
    await flush(env)
    check_memory(env)
    coverage = env.model.coverage
    dut._log.info(f"coverage {coverage} reads {env.checked_reads} skipped {env.skipped_reads}")
    for name in ("fill_collision", "queue_full", "wr_hold", "forwarded_read_repeat"):
        assert scripted.get(name, 0) > 0, f"{name} never seen in the scripted rounds: {scripted}"
    for name in ("fill_collision", "wr_hold"):
        assert coverage.get(name, 0) > scripted[name], f"{name} never seen in random traffic: {coverage}"
    assert env.checked_reads >= 500, env.checked_reads


@cocotb.test()
async def wr_hold_longest(dut):
    """Rounds of six read misses keep both cache banks written for 24 cycles,
    and writes accepted in every cycle at the start of the fills raise the WR
    hold with the last queue slot taken. Such a hold must last exactly two
    cycles more than the fill beats on the bank of the queue head, the
    longest that the sector-write queue allows, and no hold may last longer."""
    drains = QUEUE - (QUEUE - 2)
    env = EccEnv(dut, seed=43, fill_latency=(4, 4), spacing=1, fill_gap=0.0)
    await env.start()
    await env.run(4)
    tags = env.random_tags(60)
    writes = tags[:4]
    reads = tags[4:]
    for round_index in range(8):
        fresh = reads[6 * round_index:6 * round_index + 6]
        env.script = [request(env, KIND_READ, tag, 0) for tag in fresh]
        await env.run(8)
        target = writes[round_index % len(writes)]
        env.script = [request(env, KIND_WRITE, target, sector) for sector in (0, 2, 4, 6, 0)]
        await settle(env)
    await flush(env)
    check_memory(env)
    runs = env.model.hold_runs
    dut._log.info(f"holds (cycles, blocked) {runs}")
    assert runs, "no WR hold seen"
    over = [run for run in runs if run[0] > run[1] + drains]
    assert not over, f"holds longer than the fill beats on the head's bank plus {drains}: {over}"
    longest = [run for run in runs if run[0] == run[1] + drains and run[1] >= 8]
    assert longest, f"no hold of the longest length over eight or more fill beats: {runs}"


# -----------------------------------------------------------------------------
# Copy of dirty victims
# -----------------------------------------------------------------------------
@cocotb.test()
async def copy_dirty_victim(dut):
    env = EccEnv(dut, seed=15)
    await env.start()
    await env.run(4)
    tags = env.random_tags(4 * LINES)
    script = [request(env, KIND_WRITE, tags[0], sector) for sector in range(SECTORS)]
    for index, tag in enumerate(tags[1:LINES]):
        script += [request(env, KIND_WRITE, tag, sector) for sector in range(1 + index % 4)]
    env.script = script
    await settle(env)
    env.script = [request(env, KIND_READ, tag, 0) for tag in tags[LINES:]]
    await settle(env)
    coverage = env.model.coverage
    dut._log.info(f"coverage {coverage} copies {env.checked_copies}")
    assert coverage.get("wb_full", 0) >= 1 and coverage.get("wb_partial", 0) >= 1, coverage
    assert env.checked_copies >= 4 * LINES, env.checked_copies
    hold = [entry for entry in env.log if entry["ecc_adm_wb"]]
    assert len(hold) == LINES, len(hold)
    await flush(env)
    check_memory(env)


# -----------------------------------------------------------------------------
# Flush and invalidate
# -----------------------------------------------------------------------------
@cocotb.test()
async def flush_and_invalidate(dut):
    env = EccEnv(dut, seed=16, row_code=ROWS_15)
    await env.start()
    await env.run(4)
    tags = env.random_tags(12)
    env.traffic = {"rate": 0.5, "tags": tags}
    await env.run(1500)
    env.traffic = None
    env.ready_ecc_block = 0.6
    await flush(env)
    env.ready_ecc_block = 0.0
    check_memory(env)
    assert env.model.coverage.get("flush_wb", 0) > 0, env.model.coverage

    # Every line is invalid after the flush
    mark = len(env.log)
    env.script = [request(env, KIND_READ, tag, 0) for tag in tags[:4]]
    await settle(env)
    assert all(entry["ecc_adm_fill"] for entry in decisions(env, mark))

    # Invalidate while idle
    mark = len(env.log)
    env.inval_next = 1
    await env.run(2)
    env.script = [request(env, KIND_READ, tag, 0) for tag in tags[:4]]
    await settle(env)
    assert all(entry["ecc_adm_fill"] for entry in decisions(env, mark))


# -----------------------------------------------------------------------------
# ECC off
# -----------------------------------------------------------------------------
@cocotb.test()
async def ecc_off_quiet(dut):
    env = EccEnv(dut, seed=17)
    env.ecc_on = 0
    await env.start()
    await env.run(4)
    env.traffic = {"rate": 0.7, "tags": env.random_tags(30)}
    await env.run(800)
    log = decisions(env)
    assert len(log) > 300, len(log)
    assert not any(entry["ecc_adm_use"] or entry["ecc_adm_fill"] or entry["ecc_adm_wait"]
                   or entry["ecc_adm_wb"] for entry in log)


# -----------------------------------------------------------------------------
# Random traffic with reset under traffic
# -----------------------------------------------------------------------------
async def random_traffic(dut, seed, row_code):
    env = EccEnv(dut, seed=seed, row_code=row_code, fill_latency=(2, 9))
    await env.start()
    await env.run(4)
    env.traffic = {"rate": 0.7, "tags": env.random_tags(RANDOM_TAGS)}
    await env.run(4000)
    await env.reset(3)
    await env.run(4000)
    env.traffic = None
    await flush(env)
    check_memory(env)
    coverage = env.model.coverage
    dut._log.info(f"coverage {coverage} reads {env.checked_reads} copies {env.checked_copies} "
                  f"skipped {env.skipped_reads}")
    for name in ("hit", "miss", "fill", "wait", "host_wb", "wb_full", "wb_partial", "flush_wb",
                 "recent_sweep", "victim_not_recent", "wr_during_copy"):
        assert coverage.get(name, 0) > 0, f"{name} never seen: {coverage}"


@cocotb.test()
async def random_rows16(dut):
    await random_traffic(dut, 21, ROWS_16)


@cocotb.test()
async def random_rows14(dut):
    await random_traffic(dut, 22, ROWS_14)


# -----------------------------------------------------------------------------
# Scrubs
# -----------------------------------------------------------------------------
@cocotb.test()
async def scrub_lookup(dut):
    # A scrub fills an invalid sector, waits on a pending fill, evicts a dirty
    # victim like an RMW, and a scrub that ends unwritten gives its pin back.
    env = EccEnv(dut, seed=31, fill_latency=(20, 20))
    await env.start()
    await env.run(4)
    tags = env.random_tags(LINES + 4)
    env.scrub_clean = 1.0
    env.script = [request(env, KIND_SCRUB, tags[0], 1), request(env, KIND_SCRUB, tags[0], 1),
                  request(env, KIND_WRITE, tags[0], 4)]
    await settle(env)
    first = decisions(env)
    assert [entry["ecc_adm_use"] for entry in first] == [1, 1, 1], first
    assert [entry["ecc_adm_fill"] for entry in first] == [1, 0, 0], first
    assert [entry["ecc_adm_wait"] for entry in first] == [0, 1, 0], first
    assert len({entry["ecc_adm_line"] for entry in first}) == 1, first
    assert env.model.coverage.get("scrub_unpin", 0) == 2, env.model.coverage
    assert all(line.pin == 0 for line in env.model.lines), "a clean scrub kept its pin"

    # Dirty every line with writes, then scrubs that miss must evict
    mark = len(env.log)
    env.scrub_clean = 0.0
    env.script = [request(env, KIND_WRITE, tag, 0) for tag in tags[1:LINES + 1]]
    env.script += [request(env, KIND_SCRUB, tag, 2) for tag in tags[LINES + 1:]]
    await settle(env)
    scrubs = [entry for entry in decisions(env, mark) if entry["request"]["kind"] == KIND_SCRUB]
    assert len(scrubs) == 3 and all(entry["ecc_adm_wb"] and entry["ecc_adm_fill"]
                                    for entry in scrubs), scrubs
    await flush(env)
    check_memory(env)


@cocotb.test()
async def random_scrubs(dut):
    # Random host lines with scrubs, half of which end without a WR. The fill
    # latency is fixed as a PHY's read latency is, because this many fills with
    # a random latency bunch their beats beyond what the shared data bus allows
    # and overflow the sector-write queue of the model.
    env = EccEnv(dut, seed=32, row_code=ROWS_16, fill_latency=(6, 6))
    await env.start()
    await env.run(4)
    env.traffic = {"rate": 0.7, "tags": env.random_tags(RANDOM_TAGS), "mix": [35, 25, 15, 25]}
    await env.run(6000)
    env.traffic = None
    await flush(env)
    check_memory(env)
    coverage = env.model.coverage
    dut._log.info(f"coverage {coverage} reads {env.checked_reads}")
    for name in ("hit", "miss", "fill", "wait", "host_wb", "scrub_unpin"):
        assert coverage.get(name, 0) > 0, f"{name} never seen: {coverage}"
    assert all(line.pin == 0 for line in env.model.lines), "pins left after the flush"


# Address map of the fill and write-back, checked against the table directly
@cocotb.test()
async def ecc_address_table(dut):
    assert ecc_address((1, 2, 0x1234, 3), ROWS_16) == (1, 6, 0xE000 | (0x1234 >> 3), (4 << 2) | 3)
    assert ecc_address((0, 5, 0x0ABC, 1), ROWS_14) == (0, 1, 0x3800 | (0x0ABC >> 3), (4 << 2) | 1)
    assert ecc_address((0, 7, 0x7FF8, 2), ROWS_15) == (0, 3, 0x7000 | 0x0FFF, 2)
    env = EccEnv(dut, seed=23, row_code=ROWS_14)
    await env.start()
    await env.run(4)
    env.script = [request(env, KIND_READ, (1, 3, 0x2ACF, 2), 6)]
    await settle(env)
    entry = decisions(env)[0]
    assert (entry["ecc_adm_fill_rank"], entry["ecc_adm_fill_bank"], entry["ecc_adm_fill_row"],
            entry["ecc_adm_fill_col"]) == (1, 7, 0x3800 | (0x2ACF >> 3), (7 << 2) | 2), entry
