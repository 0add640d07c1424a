# =============================================================================
# ecc_env.py : scheduler and DFI stand-in around the ECC cache
# =============================================================================

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly

from ecc_model import (KIND_READ, KIND_RMW, KIND_SCRUB, KIND_WRITE, MASK64, SECTORS, SKIP, EccModel,
                       ModelError, ecc_address, row_count)

HOST_ENTRIES = 24
POOL = list(range(24, 32))
MERGE_LINES = 8

INPUTS = ["ecc_on", "ecc_flush_req", "ecc_inval", "cfg_row_bits", "arb_req_valid", "arb_req_kind",
          "arb_req_rank", "arb_req_bank", "arb_req_row", "arb_req_col", "sched_adm_fill_entry",
          "sched_adm_wb_entry", "sched_adm_wb_merge", "sched_ready_ecc", "dfi_ecc_rd_valid",
          "dfi_ecc_rd_line", "dfi_ecc_rd_sector", "dfi_ecc_rd_unpin", "dfi_ecc_unpin_valid",
          "dfi_ecc_unpin_line", "dfi_ecc_wr_valid",
          "dfi_ecc_wr_line", "dfi_ecc_wr_sector", "dfi_ecc_wr_bytes", "dfi_fill_valid",
          "dfi_fill_line", "dfi_fill_beat", "dfi_fill_entry", "dfi_fill_data"]

OUTPUTS = ["ecc_adm_use", "ecc_adm_line", "ecc_adm_fill", "ecc_adm_fill_rank", "ecc_adm_fill_bank",
           "ecc_adm_fill_row", "ecc_adm_fill_col", "ecc_adm_wait", "ecc_adm_wait_entry", "ecc_adm_wb",
           "ecc_adm_wb_full", "ecc_adm_wb_rank", "ecc_adm_wb_bank", "ecc_adm_wb_row",
           "ecc_adm_wb_col", "ecc_room", "ecc_fill_done_valid", "ecc_fill_done_entry",
           "ecc_copy_done_valid", "ecc_copy_done_entry", "ecc_col_hold", "ecc_wr_hold", "ecc_copy_lines",
           "ecc_idle", "ecc_flush_done", "ecc_copy_valid", "ecc_copy_merge", "ecc_copy_beat",
           "ecc_copy_data", "ecc_copy_sector_valid", "ecc_rd_bytes"]


def job_is_clean_scrub(job, rng, share):
    """Whether a scrub's line had no corrected word, drawn once per scrub."""
    if job.kind != KIND_SCRUB:
        return False
    if job.clean is None:
        job.clean = rng.random() < share
    return job.clean


class Job:
    """A host line or scrub in the stand-in scheduler."""

    def __init__(self, serial, kind, tag, sector, admit):
        self.serial = serial
        self.kind = kind
        self.tag = tag
        self.sector = sector
        self.admit = admit
        self.line = None
        self.blocker = None
        self.rd_cycle = None
        self.done_cycle = None
        self.entry = None
        self.clean = None


class EccEnv:
    def __init__(self, dut, seed, row_code=2, fill_latency=(3, 6), spacing=4, fill_gap=0.1,
                 watchdog=200_000):
        self.dut = dut
        self.rng = random.Random(seed)
        self.row_code = row_code
        self.model = EccModel(row_code)
        self.fill_latency = fill_latency
        self.spacing = spacing
        self.fill_gap = fill_gap
        self.oldest_first = False
        self.scrub_clean = 0.5
        self.ready_ecc_block = 0.0
        self.watchdog = watchdog
        self.cycle = 0
        self.ecc_on = 1
        self.flush_req = 0
        self.inval_next = 0
        self.traffic = None
        self.script = []
        self.errors = []
        self.log = []
        self.room_history = [0, 0]
        self.dram = {}
        self.truth = {}
        self.checked_reads = 0
        self.checked_copies = 0
        self.skipped_reads = 0
        self.retired = 0
        self.in_reset = False
        self.at_falling = False
        self.issue_enabled = True
        self.host_entries = HOST_ENTRIES
        self.clear_queues()

    def clear_queues(self):
        self.jobs = []
        self.fills = {}
        self.wbs = {}
        self.merge = {}
        self.host_used = 0
        self.pool_free = list(POOL)
        self.merge_free = list(range(MERGE_LINES))
        self.beats = []
        self.bus_next = 0
        self.last_accept = -100
        self.wr_next = None
        self.wr_pending = None
        self.pending_read = None
        self.read_truth = None
        self.read_truth_next = None
        self.ready_ecc_next = False
        self.recent_done = {}
        self.order = 0

    # -------------------------------------------------------------------------
    # Backing memory of the carve-out
    # -------------------------------------------------------------------------
    def dram_line(self, addr):
        if addr not in self.dram:
            self.dram[addr] = [self.rng.getrandbits(64) for _ in range(SECTORS)]
        return self.dram[addr]

    def truth_of(self, addr, sector):
        if (addr, sector) not in self.truth:
            self.truth[(addr, sector)] = self.dram_line(addr)[sector]
        return self.truth[(addr, sector)]

    # -------------------------------------------------------------------------
    # Start and reset
    # -------------------------------------------------------------------------
    async def start(self):
        cocotb.start_soon(Clock(self.dut.clk, 10, unit="ns").start())
        await self.reset(4)

    async def reset(self, cycles):
        dut = self.dut
        await FallingEdge(dut.clk)
        self.in_reset = True
        dut.rst_n.value = 0
        self.drive(self.idle_inputs())
        await ClockCycles(dut.clk, cycles)
        self.model.reset()
        self.clear_queues()
        self.truth = {}
        self.room_history = [0, 0]
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.in_reset = False
        self.at_falling = True

    def idle_inputs(self):
        inp = {name: 0 for name in INPUTS}
        inp["ecc_on"] = self.ecc_on
        inp["cfg_row_bits"] = self.row_code
        return inp

    def drive(self, inp):
        for name, value in inp.items():
            getattr(self.dut, name).value = value

    # -------------------------------------------------------------------------
    # Requests
    # -------------------------------------------------------------------------
    def make_request(self, kind, rank, bank, row, col):
        return {"kind": kind, "rank": rank, "bank": bank, "row": row, "col": col}

    def random_request(self, tags):
        rank, bank, row, col_high = self.rng.choice(tags)
        mix = self.traffic.get("mix", [45, 35, 20])
        kinds = [KIND_READ, KIND_WRITE, KIND_RMW, KIND_SCRUB][:len(mix)]
        kind = self.rng.choices(kinds, mix)[0]
        sector = self.rng.choice(self.traffic.get("sectors", range(SECTORS)))
        return self.make_request(kind, rank, bank, row, (col_high << 3) | sector)

    def random_tags(self, count):
        n = row_count(self.row_code)
        tags = set()
        while len(tags) < count:
            row = self.rng.randrange(1 << n)
            if (row >> (n - 3)) == 0b111:
                continue
            tags.add((self.rng.getrandbits(1), self.rng.randrange(8), row, self.rng.randrange(4)))
        return sorted(tags)

    def admissible(self):
        return (self.room_history[-1] and self.host_used < self.host_entries
                and len(self.pool_free) >= 2 and len(self.merge_free) >= 1)

    # -------------------------------------------------------------------------
    # Command choice, one accept per cycle
    # -------------------------------------------------------------------------
    def older_open(self, job):
        for other in self.jobs:
            if other.serial >= job.serial:
                break
            if other.tag == job.tag and other.sector == job.sector:
                return True
        return False

    def eligible(self):
        hold = self.model.hold()
        wr_hold = self.model.wr_hold()
        copy_lines = self.model.copy_lines()
        if not self.issue_enabled or self.cycle - self.last_accept < self.spacing:
            return []
        found = []
        for entry, fill in self.fills.items():
            if fill["issued"] or hold:
                continue
            if any(wb["serial"] < fill["serial"] and wb["addr"] == fill["addr"] for wb in self.wbs.values()):
                continue
            found.append(("fill", entry))
        for job in self.jobs:
            if job.blocker is not None and job.blocker in self.fills:
                continue
            if self.older_open(job) or job.line is None:
                continue
            if self.recent_done.get((job.tag, job.sector), -100) + 2 > self.cycle:
                continue
            if job.kind in (KIND_READ, KIND_RMW, KIND_SCRUB) and job.rd_cycle is None:
                if not hold:
                    found.append(("rd", job))
            elif job.kind == KIND_WRITE or (job.rd_cycle is not None and self.cycle >= job.rd_cycle + 2):
                # A scrub that ends unwritten sends no sector write
                if copy_lines >> job.line & 1:
                    continue
                if wr_hold and not job_is_clean_scrub(job, self.rng, self.scrub_clean):
                    continue
                found.append(("wr", job))
        return found

    def plan(self):
        inp = self.idle_inputs()
        inp["ecc_flush_req"] = self.flush_req
        inp["ecc_inval"] = self.inval_next
        self.inval_next = 0

        # Admission
        request = None
        if self.admissible():
            if self.script:
                request = self.script.pop(0)
            elif self.traffic is not None and self.rng.random() < self.traffic["rate"]:
                request = self.random_request(self.traffic["tags"])
        if request is not None:
            inp.update({"arb_req_valid": 1, "arb_req_kind": request["kind"], "arb_req_rank": request["rank"],
                        "arb_req_bank": request["bank"], "arb_req_row": request["row"],
                        "arb_req_col": request["col"]})
        inp["sched_adm_fill_entry"] = self.pool_free[0] if self.pool_free else 24
        inp["sched_adm_wb_entry"] = self.pool_free[1] if len(self.pool_free) > 1 else 25
        inp["sched_adm_wb_merge"] = self.merge_free[0] if self.merge_free else 0
        inp["sched_ready_ecc"] = int(self.ready_ecc_next)

        # One command accept
        choice = self.eligible()
        if choice:
            if self.oldest_first:
                what, item = min(choice, key=self.age_of)
            else:
                what, item = self.rng.choice(choice)
            self.last_accept = self.cycle
            if what == "fill":
                fill = self.fills[item]
                fill["issued"] = True
                data = self.dram_line(fill["addr"])
                start = max(self.cycle + 1 + self.rng.randint(*self.fill_latency), self.bus_next)
                at = start
                for beat in range(4):
                    word = data[2 * beat] | (data[2 * beat + 1] << 64)
                    self.beats.append((at, fill["line"], beat, item, word))
                    at += 1 + (1 if self.rng.random() < self.fill_gap else 0)
                self.bus_next = at
            elif what == "rd":
                job = item
                inp.update({"dfi_ecc_rd_valid": 1, "dfi_ecc_rd_line": job.line,
                            "dfi_ecc_rd_sector": job.sector,
                            "dfi_ecc_rd_unpin": int(job.kind == KIND_READ)})
                job.rd_cycle = self.cycle
                self.pending_read = ecc_address(job.tag, self.row_code), job.sector
                if job.kind == KIND_READ:
                    self.finish(job)
            elif job_is_clean_scrub(item, self.rng, self.scrub_clean):
                # A scrub without a corrected word gives its pin back unwritten
                inp.update({"dfi_ecc_unpin_valid": 1, "dfi_ecc_unpin_line": item.line})
                self.finish(item)
            else:
                job = item
                self.wr_next = (job, self.rng.getrandbits(64))
                self.finish(job)
                if self.model.hold():
                    self.model.count("wr_during_copy")
        # Sector write of the WR accepted in the previous cycle
        if self.wr_pending is not None:
            job, value = self.wr_pending
            inp.update({"dfi_ecc_wr_valid": 1, "dfi_ecc_wr_line": job.line,
                        "dfi_ecc_wr_sector": job.sector, "dfi_ecc_wr_bytes": value})
        # Fill beat due now
        if self.beats and self.beats[0][0] == self.cycle:
            _, line, beat, entry, word = self.beats.pop(0)
            inp.update({"dfi_fill_valid": 1, "dfi_fill_line": line, "dfi_fill_beat": beat,
                        "dfi_fill_entry": entry, "dfi_fill_data": word})
        return inp, request

    def age_of(self, choice):
        what, item = choice
        return self.fills[item]["serial"] if what == "fill" else item.serial

    def finish(self, job):
        self.jobs.remove(job)
        self.host_used -= 1
        job.done_cycle = self.cycle
        self.recent_done[(job.tag, job.sector)] = self.cycle

    # -------------------------------------------------------------------------
    # Cycle loop
    # -------------------------------------------------------------------------
    async def run(self, cycles):
        for _ in range(cycles):
            await self.one_cycle()
            if self.errors:
                raise AssertionError("\n".join(self.errors[:10]))

    async def run_until(self, condition, limit=20_000):
        for _ in range(limit):
            if condition():
                return
            await self.one_cycle()
            if self.errors:
                raise AssertionError("\n".join(self.errors[:10]))
        raise AssertionError(f"cycle watchdog: condition not met within {limit} cycles")

    def quiet(self):
        return (not self.jobs and not self.fills and not self.wbs and not self.script
                and not self.beats and self.wr_pending is None and self.wr_next is None
                and self.model.idle() and self.model.rd_out is None and self.read_truth_next is None)

    async def one_cycle(self):
        dut = self.dut
        if self.at_falling:
            self.at_falling = False
        else:
            await FallingEdge(dut.clk)
        self.cycle += 1
        if self.cycle > self.watchdog:
            raise AssertionError("cycle watchdog expired")
        self.wr_pending, self.wr_next = self.wr_next, None
        self.pending_read = None
        self.read_truth, self.read_truth_next = self.read_truth_next, None
        inp, request = self.plan()
        self.drive(inp)
        await ReadOnly()
        got = {name: int(getattr(dut, name).value) for name in OUTPUTS}
        try:
            expect, copy_beat, rd_bytes = self.model.step(inp)
        except ModelError as error:
            self.errors.append(f"cycle {self.cycle}: model: {error}")
            return
        self.compare(expect, got, copy_beat, rd_bytes)
        self.after(inp, request, expect, got, copy_beat)

    def compare(self, expect, got, copy_beat, rd_bytes):
        for name, value in expect.items():
            if got[name] != value:
                self.errors.append(f"cycle {self.cycle}: {name} is {got[name]:#x}, model {value:#x}")
        if copy_beat is not None:
            checks = (("ecc_copy_merge", copy_beat["merge"]), ("ecc_copy_beat", copy_beat["beat"]),
                      ("ecc_copy_sector_valid", copy_beat["sectors"][0] | (copy_beat["sectors"][1] << 1)))
            for name, value in checks:
                if got[name] != value:
                    self.errors.append(f"cycle {self.cycle}: {name} is {got[name]}, model {value}")
            for half in (0, 1):
                if copy_beat["sectors"][half]:
                    word = (got["ecc_copy_data"] >> (64 * half)) & MASK64
                    if word != copy_beat["data"][half]:
                        self.errors.append(f"cycle {self.cycle}: copy sector {2 * copy_beat['beat'] + half} "
                                           f"is {word:#x}, model {copy_beat['data'][half]:#x}")
            self.checked_copies += 1
        if rd_bytes is SKIP:
            self.skipped_reads += 1
            self.read_truth = None
        elif rd_bytes is not None:
            if got["ecc_rd_bytes"] != rd_bytes:
                self.errors.append(f"cycle {self.cycle}: ecc_rd_bytes is {got['ecc_rd_bytes']:#x}, "
                                   f"model {rd_bytes:#x}")
            self.checked_reads += 1
        if self.read_truth is not None:
            if got["ecc_rd_bytes"] != self.read_truth:
                self.errors.append(f"cycle {self.cycle}: ecc_rd_bytes is {got['ecc_rd_bytes']:#x}, "
                                   f"memory holds {self.read_truth:#x}")
            self.read_truth = None

    def after(self, inp, request, expect, got, copy_beat):
        self.room_history.append(expect["ecc_room"])
        if len(self.room_history) > 4:
            self.room_history.pop(0)
        if self.pending_read is not None:
            self.read_truth_next = self.truth_of(*self.pending_read)

        # Admission bookkeeping follows the model: write-back, fill, then line
        admission = {k: v for k, v in expect.items() if k.startswith("ecc_adm")}
        if request is not None or expect["ecc_adm_wb"]:
            self.log.append({"cycle": self.cycle, "request": request, **admission})
        if expect["ecc_adm_wb"]:
            self.order += 1
            entry = inp["sched_adm_wb_entry"]
            self.pool_free.remove(entry)
            self.merge_free.remove(inp["sched_adm_wb_merge"])
            addr = (expect["ecc_adm_wb_rank"], expect["ecc_adm_wb_bank"], expect["ecc_adm_wb_row"],
                    expect["ecc_adm_wb_col"])
            self.wbs[entry] = {"addr": addr, "merge": inp["sched_adm_wb_merge"], "copied": None,
                               "serial": self.order, "full": expect["ecc_adm_wb_full"]}
            self.merge[inp["sched_adm_wb_merge"]] = [None] * SECTORS
        fill_entry = None
        if expect["ecc_adm_fill"]:
            self.order += 1
            fill_entry = inp["sched_adm_fill_entry"]
            self.pool_free.remove(fill_entry)
            addr = (expect["ecc_adm_fill_rank"], expect["ecc_adm_fill_bank"], expect["ecc_adm_fill_row"],
                    expect["ecc_adm_fill_col"])
            self.fills[fill_entry] = {"addr": addr, "line": expect["ecc_adm_line"], "issued": False,
                                      "serial": self.order}
        if request is not None:
            self.order += 1
            tag = (request["rank"], request["bank"], request["row"], request["col"] >> 3)
            job = Job(self.order, request["kind"], tag, request["col"] & 7, self.cycle)
            if expect["ecc_adm_use"]:
                self.host_used += 1
                job.line = expect["ecc_adm_line"]
                job.blocker = fill_entry
                if expect["ecc_adm_wait"]:
                    job.blocker = expect["ecc_adm_wait_entry"]
                self.jobs.append(job)

        # Sector writes change the memory the unit must show
        if inp["dfi_ecc_wr_valid"]:
            job = self.wr_pending[0]
            self.truth[(ecc_address(job.tag, self.row_code), job.sector)] = inp["dfi_ecc_wr_bytes"]

        # Completions
        if got["ecc_fill_done_valid"]:
            entry = got["ecc_fill_done_entry"]
            if entry in self.fills:
                del self.fills[entry]
                self.pool_free.append(entry)
                self.pool_free.sort()
        if got["ecc_copy_valid"]:
            merge = self.merge.get(got["ecc_copy_merge"])
            if merge is not None:
                beat = got["ecc_copy_beat"]
                for half in (0, 1):
                    if (got["ecc_copy_sector_valid"] >> half) & 1:
                        merge[2 * beat + half] = (got["ecc_copy_data"] >> (64 * half)) & MASK64
        if got["ecc_copy_done_valid"]:
            entry = got["ecc_copy_done_entry"]
            if entry in self.wbs:
                self.wbs[entry]["copied"] = self.cycle + self.rng.randint(3, 8)
        self.retire_writebacks()
        self.ready_ecc_next = (len(self.pool_free) >= 2 and len(self.merge_free) >= 2
                               and self.rng.random() >= self.ready_ecc_block)

    def retire_writebacks(self):
        for entry in sorted(self.wbs, key=lambda key: self.wbs[key]["serial"]):
            wb = self.wbs[entry]
            if wb["copied"] is None or wb["copied"] > self.cycle:
                continue
            if any(other["serial"] < wb["serial"] and other["addr"] == wb["addr"]
                   for other in self.wbs.values()):
                continue
            line = self.dram_line(wb["addr"])
            for sector, value in enumerate(self.merge[wb["merge"]]):
                if value is not None:
                    line[sector] = value
            del self.wbs[entry]
            self.pool_free.append(entry)
            self.pool_free.sort()
            self.merge_free.append(wb["merge"])
            self.merge_free.sort()
            self.retired += 1
