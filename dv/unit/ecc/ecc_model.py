# =============================================================================
# ecc_model.py : cycle model of the ECC line cache
# =============================================================================

LINES = 64
SECTORS = 8
QUEUE = 4
KIND_READ, KIND_WRITE, KIND_RMW, KIND_SCRUB = 0, 1, 2, 5
ROWS_14, ROWS_15, ROWS_16 = 0, 1, 2
MASK64 = (1 << 64) - 1
SKIP = "skip"


def row_count(code):
    return {ROWS_14: 14, ROWS_15: 15}.get(code, 16)


def data_tag(rank, bank, row, col):
    return (rank, bank, row, col >> 3)


def ecc_address(tag, row_code):
    """ECC line (rank, bank, row, col) of a cache tag."""
    rank, bank, row, col_high = tag
    n = row_count(row_code)
    ecc_row = (0b111 << (n - 3)) | (row >> 3)
    ecc_col = ((row & 7) << 2) | col_high
    return (rank, bank ^ 4, ecc_row, ecc_col)


class ModelError(AssertionError):
    pass


class CacheLine:
    def __init__(self):
        self.tag = None
        self.valid = [False] * SECTORS
        self.dirty = [False] * SECTORS
        self.data = [None] * SECTORS
        self.pin = 0
        self.pending = None


class EccModel:
    """Cycle model of one channel's ECC cache, driven with the inputs of each
    cycle and returning the outputs the unit must show in that cycle."""

    def __init__(self, row_code):
        self.row_code = row_code
        self.coverage = {}
        self.reset()

    def reset(self):
        self.lines = [CacheLine() for _ in range(LINES)]
        self.victim = {"line": 0, "ok": False, "dirty": False,
                       "sectors": [False] * SECTORS, "addr": None}
        self.pointer = 0
        self.recent = [False] * LINES
        self.room = False
        self.ready_ecc = False
        self.queue = []
        self.wr_hold_q = False
        self.hold_cycles = 0
        self.hold_blocked = 0
        self.hold_runs = []
        self.active = None
        self.waiting = None
        self.copy_out = None
        self.copy_done_out = None
        self.rd_out = None
        self.fill_done_out = None
        self.flush_done = False

    def count(self, name):
        self.coverage[name] = self.coverage.get(name, 0) + 1

    # -------------------------------------------------------------------------
    # Registered state seen by the environment before a cycle
    # -------------------------------------------------------------------------
    def hold(self):
        return self.active is not None

    def wr_hold(self):
        return self.wr_hold_q

    def copy_lines(self):
        return sum(1 << copy["line"] for copy in (self.active, self.waiting) if copy is not None)

    def data_idle(self):
        return (not self.queue and self.active is None and self.waiting is None
                and self.copy_out is None and self.copy_done_out is None)

    def idle(self):
        return (self.data_idle() and all(line.pending is None for line in self.lines)
                and self.fill_done_out is None)

    def find(self, tag):
        for index, line in enumerate(self.lines):
            if line.tag == tag:
                return index
        return None

    # -------------------------------------------------------------------------
    # One cycle
    # -------------------------------------------------------------------------
    def step(self, inp):
        lines = self.lines
        expect = {
            "ecc_room": int(self.room),
            "ecc_fill_done_valid": int(self.fill_done_out is not None),
            "ecc_copy_valid": int(self.copy_out is not None),
            "ecc_copy_done_valid": int(self.copy_done_out is not None),
            "ecc_col_hold": int(self.active is not None),
            "ecc_wr_hold": int(self.wr_hold_q),
            "ecc_copy_lines": self.copy_lines(),
            "ecc_flush_done": int(self.flush_done),
            "ecc_idle": int(self.idle()),
        }
        if self.fill_done_out is not None:
            expect["ecc_fill_done_entry"] = self.fill_done_out
        if self.copy_done_out is not None:
            expect["ecc_copy_done_entry"] = self.copy_done_out
        copy_beat = self.copy_out
        rd_bytes = self.rd_out

        # Admission decisions
        kind = inp["arb_req_kind"]
        # A scrub is looked up like a read-modify-write
        use = bool(inp["ecc_on"] and inp["arb_req_valid"] and
                   kind in (KIND_READ, KIND_WRITE, KIND_RMW, KIND_SCRUB))
        tag = data_tag(inp["arb_req_rank"], inp["arb_req_bank"], inp["arb_req_row"], inp["arb_req_col"])
        sector = inp["arb_req_col"] & 7
        hit = self.find(tag) if use else None
        miss = use and hit is None
        line = hit if hit is not None else self.victim["line"]
        needs_data = kind != KIND_WRITE
        fill = wait = False
        if use and hit is not None:
            if needs_data and not lines[hit].valid[sector]:
                if lines[hit].pending is not None:
                    wait = True
                else:
                    fill = True
        elif miss:
            if not self.victim["ok"]:
                raise ModelError("miss admitted with no unpinned victim")
            fill = needs_data
        wb_host = miss and self.victim["dirty"]
        flush_wb = bool(inp["ecc_flush_req"] and not self.flush_done and not inp["arb_req_valid"]
                        and self.ready_ecc and self.victim["ok"] and self.victim["dirty"]
                        and self.waiting is None)
        wb = wb_host or flush_wb
        expect.update({"ecc_adm_use": int(use), "ecc_adm_fill": int(fill),
                       "ecc_adm_wait": int(wait), "ecc_adm_wb": int(wb)})
        if use or flush_wb:
            expect["ecc_adm_line"] = line
        if fill:
            addr = ecc_address(tag, self.row_code)
            expect.update({"ecc_adm_fill_rank": addr[0], "ecc_adm_fill_bank": addr[1],
                           "ecc_adm_fill_row": addr[2], "ecc_adm_fill_col": addr[3]})
        if wait:
            expect["ecc_adm_wait_entry"] = lines[hit].pending
        if wb:
            addr = self.victim["addr"]
            expect.update({"ecc_adm_wb_full": int(all(self.victim["sectors"])),
                           "ecc_adm_wb_rank": addr[0], "ecc_adm_wb_bank": addr[1],
                           "ecc_adm_wb_row": addr[2], "ecc_adm_wb_col": addr[3]})
        if use:
            self.count("hit" if hit is not None else "miss")
        for name, flag in (("fill", fill), ("wait", wait), ("host_wb", wb_host), ("flush_wb", flush_wb)):
            if flag:
                self.count(name)

        # State seen at the start of the cycle
        pins_start = [entry.pin for entry in lines]
        valid_start = [list(entry.valid) for entry in lines]
        data_start = [list(entry.data) for entry in lines]
        any_dirty_start = any(any(entry.dirty) for entry in lines)
        pending_start = any(entry.pending is not None for entry in lines)
        data_idle_start = self.data_idle()
        queue_start = list(self.queue)

        # Eviction and flush write-back
        new_copy = None
        if wb:
            victim = lines[line]
            if victim.valid != self.victim["sectors"]:
                raise ModelError("victim sector bits changed after the victim was chosen")
            new_copy = {"line": line, "sectors": list(victim.valid), "data": list(victim.data),
                        "merge": inp["sched_adm_wb_merge"], "entry": inp["sched_adm_wb_entry"],
                        "beat": 0}
            self.count("wb_full" if all(victim.valid) else "wb_partial")
        if miss:
            victim = lines[line]
            victim.tag = tag
            victim.valid = [False] * SECTORS
            victim.dirty = [False] * SECTORS
            victim.data = [None] * SECTORS
        if flush_wb:
            lines[line].dirty = [False] * SECTORS

        # Pins and fills
        if use:
            lines[line].pin += 1
        if fill:
            if lines[line].pending is not None:
                raise ModelError("second fill of a line")
            lines[line].pending = inp["sched_adm_fill_entry"]
        fill_banks = []
        fill_done_next = None
        if inp["dfi_fill_valid"]:
            target = lines[inp["dfi_fill_line"]]
            if target.pending != inp["dfi_fill_entry"]:
                raise ModelError("fill beat for a line without that fill pending")
            beat = inp["dfi_fill_beat"]
            for half in (0, 1):
                index = 2 * beat + half
                if not valid_start[inp["dfi_fill_line"]][index]:
                    target.valid[index] = True
                    target.data[index] = (inp["dfi_fill_data"] >> (64 * half)) & MASK64
                    fill_banks.append(half)
                    self.count("fill_sector")
                else:
                    self.count("fill_sector_kept")
            if beat == 3:
                target.pending = None
                fill_done_next = inp["dfi_fill_entry"]

        # Sector writes and unpins
        if inp["dfi_ecc_wr_valid"]:
            target = lines[inp["dfi_ecc_wr_line"]]
            index = inp["dfi_ecc_wr_sector"]
            target.valid[index] = True
            target.dirty[index] = True
            target.data[index] = inp["dfi_ecc_wr_bytes"]
            target.pin -= 1
        if inp["dfi_ecc_rd_valid"] and inp["dfi_ecc_rd_unpin"]:
            lines[inp["dfi_ecc_rd_line"]].pin -= 1
        if inp["dfi_ecc_unpin_valid"]:
            lines[inp["dfi_ecc_unpin_line"]].pin -= 1
            self.count("scrub_unpin")
        for entry in lines:
            if entry.pin < 0:
                raise ModelError("pin count below zero")

        # Capture read, which sees every sector write of earlier cycles
        rd_next = None
        if inp["dfi_ecc_rd_valid"]:
            key = (inp["dfi_ecc_rd_line"], inp["dfi_ecc_rd_sector"])
            same_write = inp["dfi_ecc_wr_valid"] and (inp["dfi_ecc_wr_line"], inp["dfi_ecc_wr_sector"]) == key
            same_fill = (inp["dfi_fill_valid"] and inp["dfi_fill_line"] == key[0]
                         and (key[1] >> 1) == inp["dfi_fill_beat"] and (key[1] & 1) in fill_banks)
            rd_next = SKIP if (same_write or same_fill) else data_start[key[0]][key[1]]
            if any(entry[:2] == key for entry in queue_start):
                self.count("forwarded_read")
            if any(entry[:2] == key for entry in queue_start[1:]):
                self.count("forwarded_read_younger")
            if sum(entry[:2] == key for entry in queue_start) >= 2:
                self.count("forwarded_read_repeat")

        # Sector-write queue
        if inp["dfi_ecc_wr_valid"]:
            bank = inp["dfi_ecc_wr_sector"] & 1
            busy = any((entry[1] & 1) == bank for entry in queue_start)
            direct = bank not in fill_banks and not busy
            if bank in fill_banks:
                self.count("fill_collision")
        else:
            direct = True
        queue = list(queue_start)
        if queue and (queue[0][1] & 1) not in fill_banks:
            queue.pop(0)
        if not direct:
            queue.append((inp["dfi_ecc_wr_line"], inp["dfi_ecc_wr_sector"]))
            self.count("queued_write")
        if len(queue) > QUEUE:
            raise ModelError("sector-write queue overflow")
        if len(queue) == QUEUE:
            self.count("queue_full")
        if self.wr_hold_q:
            self.count("wr_hold")
            self.hold_cycles += 1
            if queue_start and (queue_start[0][1] & 1) in fill_banks:
                self.hold_blocked += 1
        elif self.hold_cycles:
            self.hold_runs.append((self.hold_cycles, self.hold_blocked))
            self.hold_cycles = 0
            self.hold_blocked = 0
        self.queue = queue
        self.wr_hold_q = len(queue) >= QUEUE - 1

        # Copy engine
        copy_next = None
        if self.active is not None:
            active = self.active
            beat = active["beat"]
            copy_next = {"beat": beat, "merge": active["merge"], "entry": active["entry"],
                         "sectors": active["sectors"][2 * beat:2 * beat + 2],
                         "data": active["data"][2 * beat:2 * beat + 2]}
        copy_done_next = None
        if self.copy_out is not None and self.copy_out["beat"] == 3:
            copy_done_next = self.copy_out["entry"]
        last = self.active is not None and self.active["beat"] == 3
        stays = self.active is not None and not last
        if stays:
            self.active["beat"] += 1
            if new_copy is not None:
                if self.waiting is not None:
                    raise ModelError("third copy queued")
                self.waiting = new_copy
        else:
            if self.waiting is not None:
                self.active = self.waiting
                self.waiting = new_copy
            else:
                self.active = new_copy

        # Invalidate and flush completion
        flush_clear = bool(inp["ecc_flush_req"] and not self.flush_done and not any_dirty_start
                           and not self.victim["dirty"] and not flush_wb and data_idle_start
                           and not pending_start)
        if inp["ecc_inval"] or flush_clear:
            for entry in lines:
                entry.tag = None
                entry.valid = [False] * SECTORS
                entry.dirty = [False] * SECTORS
                entry.data = [None] * SECTORS
            self.count("invalidate")
        flush_done_next = bool(inp["ecc_flush_req"] and (self.flush_done or flush_clear))

        # Victim for the next cycle
        queued = {entry[0] for entry in self.queue}
        candidate = [pins_start[index] == 0 and not (use and line == index) and index not in queued
                     for index in range(LINES)]
        dirty = [any(entry.dirty) for entry in lines]
        clean = [candidate[index] and not dirty[index] for index in range(LINES)]
        dirty_candidate = [candidate[index] and dirty[index] for index in range(LINES)]
        fresh = [candidate[index] and not self.recent[index] for index in range(LINES)]
        fresh_clean = [fresh[index] and not dirty[index] for index in range(LINES)]
        fresh_dirty = [fresh[index] and dirty[index] for index in range(LINES)]
        if inp["ecc_flush_req"]:
            prefer = dirty_candidate
        elif any(fresh_clean):
            prefer = fresh_clean
        elif any(fresh_dirty):
            prefer = fresh_dirty
        elif any(clean):
            prefer = clean
        else:
            prefer = dirty_candidate
        plain = dirty_candidate if inp["ecc_flush_req"] else clean if any(clean) else dirty_candidate
        sweep = not any(fresh)
        if sweep:
            self.count("recent_sweep")
        for index in range(LINES):
            if inp["ecc_inval"] or flush_clear:
                self.recent[index] = False
            elif use and line == index:
                self.recent[index] = True
            elif sweep and pins_start[index] == 0:
                self.recent[index] = False
        order = list(range(self.pointer, LINES)) + list(range(0, self.pointer))
        chosen = next((index for index in order if prefer[index]), 0)
        if any(prefer) and chosen != next((index for index in order if plain[index]), 0):
            self.count("victim_not_recent")
        if miss or flush_wb:
            self.pointer = (self.victim["line"] + 1) % LINES
        chosen_line = lines[chosen]
        self.victim = {
            "line": chosen,
            "ok": any(prefer),
            "dirty": any(prefer) and dirty[chosen],
            "sectors": list(chosen_line.valid),
            "addr": ecc_address(chosen_line.tag, self.row_code) if chosen_line.tag is not None else None,
        }
        self.room = sum(candidate) >= 2 and self.active is None and self.waiting is None
        self.ready_ecc = bool(inp["sched_ready_ecc"])

        # Registered outputs of the next cycle
        self.fill_done_out = fill_done_next
        self.copy_out = copy_next
        self.copy_done_out = copy_done_next
        self.rd_out = rd_next
        self.flush_done = flush_done_next
        return expect, copy_beat, rd_bytes
