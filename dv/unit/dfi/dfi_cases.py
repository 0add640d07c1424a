# =============================================================================
# dfi_cases.py : cocotb cases of the DFI unit
# =============================================================================

import random
from collections import defaultdict

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

import dfi_model as ecc

CMD_ACT, CMD_RD, CMD_WR, CMD_PRE, CMD_PREA, CMD_REFPB = 1, 2, 3, 4, 5, 6
CMD_MRW, CMD_MRR, CMD_ZQSTART = 8, 9, 10
CMD_CBTENTER, CMD_CBTEXIT, CMD_MPC = 12, 13, 14
MPC_RDDQ_CAL, MPC_WR_FIFO, MPC_RD_FIFO, MPC_OSC_START, MPC_OSC_STOP = 0, 1, 2, 3, 4
MRF_OSC_LO, MRF_OSC_HI = 12, 13
FIFO_TAPS = 0xB400
KIND_READ, KIND_WRITE, KIND_RMW, KIND_FILL, KIND_WB, KIND_SCRUB = 0, 1, 2, 3, 4, 5
HOST_ENTRIES = 24
CHAN_FIRST = 24
MERGE_LINES = 8
ECC_LINE_W = 6
RD_LATENCY = 6
WRITE_LATENCY = 4
FULL_STRB = (1 << 64) - 1

# Extra cycles between a PHY read beat and the unit's output
PLAIN_DELAY = 1
DECODE_DELAY = 2

INPUTS = [
    "fsw_tim_load", "cfg_wl", "cfg_ca_delay", "fsw_cat_rank", "cat_delay_valid", "cat_delay",
    "seq_cmd_valid", "seq_cmd", "seq_cmd_rank",
    "seq_cmd_mrf", "seq_cmd_mrv", "ref_cmd_valid", "ref_cmd_urgent", "ref_cmd", "ref_cmd_rank",
    "ref_cmd_bank", "ref_cmd_mrf", "ref_cmd_mrv", "sched_cmd_valid", "sched_cmd", "sched_cmd_rank", "sched_cmd_bank",
    "sched_cmd_row", "sched_cmd_col", "sched_cmd_entry", "sched_cmd_kind", "sched_cmd_port",
    "sched_cmd_slot", "sched_cmd_merge", "sched_cmd_ecc", "sched_cmd_eline", "sched_adm_valid",
    "sched_adm_entry", "sched_adm_ecc", "sched_scrub_done", "sched_scrub_fixed",
    "arb_beat_valid", "arb_beat_index",
    "arb_beat_data", "arb_beat_strb", "ecc_rd_bytes", "ecc_wr_hold", "ecc_copy_valid", "ecc_copy_merge",
    "ecc_copy_beat", "ecc_copy_data", "ecc_copy_sector_valid", "phy_rd_valid", "phy_rd_data",
    "phy_mrr_valid", "phy_mrr_value", "cfg_drift_en", "cfg_lane_wl", "cfg_lane_wr",
    "cfg_lane_rd", "cfg_lane_rd_vref", "fsw_dqt_rank", "dqt_lane_valid", "dqt_lane_wl_delay",
    "dqt_lane_wr_delay", "dqt_lane_rd_delay", "dqt_lane_rd_vref", "drift_cmd_valid", "drift_cmd",
    "drift_cmd_rank", "drift_cmd_mrf", "drift_upd_req", "drift_upd_rank", "drift_upd_delay",
    "drift_measured", "drift_limit", "chan_peer_limit", "cfg_dq_stale",
]

OUTPUTS = [
    "chan_ret_valid", "chan_ret_port", "chan_ret_slot", "chan_ret_beat", "chan_ret_data",
    "chan_ret_err", "dfi_ecc_rd_valid", "dfi_ecc_rd_line", "dfi_ecc_rd_sector",
    "dfi_ecc_rd_unpin", "dfi_ecc_wr_valid", "dfi_ecc_wr_line", "dfi_ecc_wr_sector",
    "dfi_ecc_wr_bytes", "dfi_fill_valid", "dfi_fill_line", "dfi_fill_beat", "dfi_fill_entry",
    "dfi_fill_data", "dfi_ce_valid", "dfi_ce_count", "dfi_ce_addr", "dfi_ce_synd",
    "dfi_ce_word", "dfi_ce_rmw", "dfi_ue_valid", "dfi_ue_count", "dfi_ue_addr", "dfi_ue_synd",
    "dfi_ue_word", "dfi_ue_rmw", "dfi_merge_valid", "dfi_merge_line", "phy_wr_valid",
    "dfi_ce_scrub", "dfi_ue_scrub", "dfi_merge_fixed", "dfi_poison_valid", "dfi_poison_count",
    "dfi_scrub_done_valid", "dfi_scrub_done_fixed", "dfi_scrub_done_uncorr",
    "dfi_ecc_unpin_valid", "dfi_ecc_unpin_line",
    "phy_wr_data", "dfi_ref_accept", "dfi_sched_accept", "phy_cmd_valid", "phy_cmd",
    "phy_cmd_rank", "phy_cmd_bank", "phy_cmd_row", "phy_cmd_col", "phy_cmd_mrf", "phy_cmd_mrv",
    "dfi_mrr_valid", "dfi_mrr_value", "dfi_data_busy", "phy_ca_delay0", "phy_ca_delay1",
    "dfi_drift_accept", "dfi_mrr_src", "dfi_upd_done", "dfi_wr_hold", "dfi_train_rd_valid",
    "dfi_train_rd_data", "phy_lane_wl_delay", "phy_lane_wr_delay", "phy_lane_rd_delay",
    "phy_lane_rd_vref", "dfi_acc_mrf", "dfi_wr_done_valid",
]

# Valid signal and the fields recorded with it
STREAMS = {
    "ret": ("chan_ret_valid", ["chan_ret_port", "chan_ret_slot", "chan_ret_beat",
                               "chan_ret_data", "chan_ret_err"]),
    "ecc_rd": ("dfi_ecc_rd_valid", ["dfi_ecc_rd_line", "dfi_ecc_rd_sector", "dfi_ecc_rd_unpin"]),
    "ecc_wr": ("dfi_ecc_wr_valid", ["dfi_ecc_wr_line", "dfi_ecc_wr_sector", "dfi_ecc_wr_bytes"]),
    "fill": ("dfi_fill_valid", ["dfi_fill_line", "dfi_fill_beat", "dfi_fill_entry",
                                "dfi_fill_data"]),
    "ce": ("dfi_ce_valid", ["dfi_ce_count", "dfi_ce_addr", "dfi_ce_synd", "dfi_ce_word",
                            "dfi_ce_rmw", "dfi_ce_scrub"]),
    "ue": ("dfi_ue_valid", ["dfi_ue_count", "dfi_ue_addr", "dfi_ue_synd", "dfi_ue_word",
                            "dfi_ue_rmw", "dfi_ue_scrub"]),
    "merge": ("dfi_merge_valid", ["dfi_merge_line", "dfi_merge_fixed"]),
    "poison": ("dfi_poison_valid", ["dfi_poison_count"]),
    "scrub_done": ("dfi_scrub_done_valid", ["dfi_scrub_done_fixed", "dfi_scrub_done_uncorr"]),
    "unpin": ("dfi_ecc_unpin_valid", ["dfi_ecc_unpin_line"]),
    "mrr": ("dfi_mrr_valid", ["dfi_mrr_value", "dfi_mrr_src"]),
    "train": ("dfi_train_rd_valid", ["dfi_train_rd_data"]),
}


def byte_mask(strb):
    return sum(0xFF << (8 * i) for i in range(64) if (strb >> i) & 1)


def beat_of(line, beat, width=128):
    return (line >> (width * beat)) & ((1 << width) - 1)


def flip_bit(word, check, position):
    if position < 64:
        return word ^ (1 << position), check
    return word, check ^ (1 << (position - 64))


# -----------------------------------------------------------------------------
# Stored old lines: data and check bytes with planted errors
# -----------------------------------------------------------------------------
class ErrorSource:
    def __init__(self, rng, mix):
        self.rng = rng
        self.mix = mix
        self.single_left = list(range(72))
        rng.shuffle(self.single_left)
        self.single_used = set()

    def stored_line(self):
        """Return (clean data, data as read, check bytes as read)."""
        words, read_words, checks = [], [], []
        for _ in range(8):
            word = self.rng.choice([0, self.rng.getrandbits(64), self.rng.getrandbits(64)])
            check = ecc.encode(word)
            kind = self.rng.choice(self.mix)
            read_word, read_check = word, check
            if kind == "one":
                if self.single_left:
                    position = self.single_left.pop()
                else:
                    position = self.rng.randrange(72)
                self.single_used.add(position)
                read_word, read_check = flip_bit(word, check, position)
            elif kind == "two":
                first, second = self.rng.sample(range(72), 2)
                read_word, read_check = flip_bit(word, check, first)
                read_word, read_check = flip_bit(read_word, read_check, second)
            elif kind == "poison":
                read_check = check ^ ecc.POISON
            words.append(word)
            read_words.append(read_word)
            checks.append(read_check)
        return (ecc.line_of(words), ecc.line_of(read_words),
                sum(c << (8 * w) for w, c in enumerate(checks)))


def error_scenario(seed, mix, kind=None, **options):
    """A scenario and an error source drawing on one seeded generator."""
    rng = random.Random(seed)
    errors = ErrorSource(rng, mix)
    return rng, errors, (kind or Scenario)(rng, **options)


def decode_line(data, checks):
    """Model decode of a line: corrected words, kinds and syndromes."""
    results = [ecc.decode(word, (checks >> (8 * w)) & 0xFF)
               for w, word in enumerate(ecc.words_of(data))]
    return ([r[0] for r in results], [r[1] for r in results], [r[2] for r in results])


# -----------------------------------------------------------------------------
# Scenario: a timed plan of inputs and the outputs the model expects
# -----------------------------------------------------------------------------
class Scenario:
    def __init__(self, rng, ecc_on=True):
        self.rng = rng
        self.ecc_on = ecc_on
        self.inputs = defaultdict(dict)
        self.expect = {name: [] for name in STREAMS}
        self.wr_bursts = []
        self.rd_next = 20
        self.wr_next = 20
        self.adm_next = 10
        self.copy_next = 10
        self.entry_free = [0] * 32
        self.merge_free = [0] * MERGE_LINES
        self.host_entry = 0
        self.chan_entry = 0
        self.merge_next = 0
        self.scrub_free = 0
        self.cmd_used = set()
        self.flights = []
        self.mrr_used = set()
        self.end = 0
        self._set(2, fsw_tim_load=1)

    # Resource choice -----------------------------------------------------------
    def _entry(self, host, start):
        if host:
            entry = self.host_entry
            self.host_entry = (self.host_entry + 1) % HOST_ENTRIES
        else:
            entry = CHAN_FIRST + self.chan_entry
            self.chan_entry = (self.chan_entry + 1) % (32 - CHAN_FIRST)
        return entry, max(start, self.entry_free[entry])

    def _merge(self, start):
        line = self.merge_next
        self.merge_next = (self.merge_next + 1) % MERGE_LINES
        return line, max(start, self.merge_free[line])

    def _address(self):
        return (self.rng.getrandbits(1), self.rng.getrandbits(3), self.rng.getrandbits(16),
                self.rng.getrandbits(5))

    # Input plan ----------------------------------------------------------------
    def _set(self, cycle, **values):
        for name, value in values.items():
            assert name not in self.inputs[cycle], f"cycle {cycle}: {name} planned twice"
            self.inputs[cycle][name] = value
        self.end = max(self.end, cycle)

    def _admit(self, cycle, entry, ecc_flag, data, strb):
        for beat in range(4):
            values = dict(arb_beat_valid=1, arb_beat_index=beat, arb_beat_data=beat_of(data, beat),
                          arb_beat_strb=(strb >> (16 * beat)) & 0xFFFF)
            if beat == 0:
                values.update(sched_adm_valid=1, sched_adm_entry=entry, sched_adm_ecc=ecc_flag)
            self._set(cycle + beat, **values)

    def _command(self, cycle, cmd, kind, entry, ecc_flag, eline, merge, address, port=0, slot=0):
        rank, bank, row, col = address
        self._set(cycle, sched_cmd_valid=1, sched_cmd=cmd, sched_cmd_kind=kind,
                  sched_cmd_entry=entry, sched_cmd_ecc=ecc_flag, sched_cmd_eline=eline,
                  sched_cmd_merge=merge, sched_cmd_rank=rank, sched_cmd_bank=bank,
                  sched_cmd_row=row, sched_cmd_col=col, sched_cmd_port=port, sched_cmd_slot=slot)

    def _phy_read(self, rd_cycle, data):
        first = rd_cycle + RD_LATENCY
        for beat in range(4):
            self._set(first + beat, phy_rd_valid=1, phy_rd_data=beat_of(data, beat))
        return first

    # RDs keep four cycles apart so their beats never overlap, and so do WRs.
    def _cmd_slot(self, earliest):
        cycle = earliest
        while cycle in self.cmd_used:
            cycle += 1
        self.cmd_used.add(cycle)
        return cycle

    def _rd_slot(self, earliest):
        cycle = self._cmd_slot(max(self.rd_next, earliest))
        self.rd_next = cycle + 4
        return cycle

    def _wr_slot(self, earliest):
        cycle = self._cmd_slot(max(self.wr_next, earliest))
        self.wr_next = cycle + 4
        return cycle

    def _wr(self, earliest, kind, entry, ecc_flag, eline, merge, address, line_data):
        cycle = self._wr_slot(earliest)
        self._command(cycle, CMD_WR, kind, entry, ecc_flag, eline, merge, address)
        self.wr_bursts.append((cycle, line_data))
        # The PHY takes the WR a cycle after its accept and its beats follow by WL
        self.flights.append((cycle, cycle + 1 + WRITE_LATENCY + 3))
        return cycle

    # Decoded beats ---------------------------------------------------------------
    def _reports(self, first, kinds, syndromes, address, rmw, scrub=0):
        rank, bank, row, col = address
        addr = (rank << 24) | (bank << 21) | (row << 5) | col
        for beat in range(4):
            for name in ("ce", "ue"):
                hits = [w for w in (2 * beat, 2 * beat + 1) if kinds[w] == name]
                if hits:
                    word = hits[-1]
                    self.expect[name].append(
                        (first + beat + DECODE_DELAY, len(hits), addr, syndromes[word], word,
                         rmw, scrub))

    # Operations ----------------------------------------------------------------
    def read(self, errors, ecc_flag=None):
        ecc_flag = self.ecc_on if ecc_flag is None else ecc_flag
        entry, start = self._entry(True, self.rd_next)
        address = self._address()
        port, slot, eline = self.rng.getrandbits(2), self.rng.getrandbits(4), self.rng.getrandbits(ECC_LINE_W)
        _, read_data, checks = errors.stored_line()
        cycle = self._rd_slot(start)
        self._command(cycle, CMD_RD, KIND_READ, entry, ecc_flag, eline, 0, address, port, slot)
        if ecc_flag:
            self._set(cycle + 1, ecc_rd_bytes=checks)
            self.expect["ecc_rd"].append((cycle, eline, address[3] & 7, 1))
        else:
            self._set(cycle + 1, ecc_rd_bytes=self.rng.getrandbits(64))
        first = self._phy_read(cycle, read_data)
        if ecc_flag:
            words, kinds, syndromes = decode_line(read_data, checks)
            data = ecc.line_of(words)
            delay = DECODE_DELAY
            self._reports(first, kinds, syndromes, address, 0)
        else:
            kinds = ["ok"] * 8
            data = read_data
            delay = PLAIN_DELAY
        for beat in range(4):
            err = int("ue" in kinds[2 * beat:2 * beat + 2])
            self.expect["ret"].append(
                (first + beat + delay, port, slot, beat, beat_of(data, beat), err))
        self.flights.append((cycle, first + 3 + delay))
        self.entry_free[entry] = first + 8

    def write(self, ecc_flag=None):
        ecc_flag = self.ecc_on if ecc_flag is None else ecc_flag
        entry, start = self._entry(True, self.adm_next)
        address = self._address()
        eline = self.rng.getrandbits(ECC_LINE_W)
        data = self.rng.getrandbits(512)
        strb = FULL_STRB if self.rng.random() < 0.5 else self.rng.getrandbits(64)
        adm = start
        self.adm_next = adm + 4
        self._admit(adm, entry, ecc_flag, data, strb)
        cycle = self._wr(adm + 5, KIND_WRITE, entry, ecc_flag, eline, 0, address, data)
        if ecc_flag:
            self.expect["ecc_wr"].append(
                (cycle + 1, eline, address[3] & 7, ecc.line_check(data & byte_mask(strb))))
        self.entry_free[entry] = cycle + 8

    def rmw(self, errors, ecc_flag=None, strb=None):
        ecc_flag = self.ecc_on if ecc_flag is None else ecc_flag
        entry, start = self._entry(True, self.adm_next)
        merge, start = self._merge(start)
        address = self._address()
        eline = self.rng.getrandbits(ECC_LINE_W)
        new = self.rng.getrandbits(512)
        if strb is None:
            strb = self.rng.getrandbits(64) & ~(0xFF << (8 * self.rng.randrange(8)))
            for word in self.rng.sample(range(8), 2):
                strb |= 0xFF << (8 * word)
        adm = start
        self.adm_next = adm + 4
        self._admit(adm, entry, ecc_flag, new, strb)
        _, read_data, checks = errors.stored_line()
        rd = self._rd_slot(adm + 1)
        self._command(rd, CMD_RD, KIND_RMW, entry, ecc_flag, eline, merge, address)
        first = self._phy_read(rd, read_data)
        if ecc_flag:
            self._set(rd + 1, ecc_rd_bytes=checks)
            self.expect["ecc_rd"].append((rd, eline, address[3] & 7, 0))
            words, kinds, syndromes = decode_line(read_data, checks)
            old = ecc.line_of(words)
            self._reports(first, kinds, syndromes, address, 1)
            done = first + 3 + DECODE_DELAY + 1
        else:
            self._set(rd + 1, ecc_rd_bytes=self.rng.getrandbits(64))
            old = read_data
            kinds = ["ok"] * 8
            done = first + 3 + PLAIN_DELAY + 1
        self.expect["merge"].append((done, merge, int("ce" in kinds)))
        self.flights.append((rd, done))
        mask = byte_mask(strb)
        merged = (new & mask) | (old & ~mask & ((1 << 512) - 1))
        cycle = self._wr(done + 1, KIND_RMW, entry, ecc_flag, eline, merge, address, merged)
        if ecc_flag:
            final = 0
            for w, word in enumerate(ecc.words_of(merged)):
                check = ecc.encode(word)
                if kinds[w] == "ue" and ((strb >> (8 * w)) & 0xFF) != 0xFF:
                    check ^= ecc.POISON
                final |= check << (8 * w)
            self.expect["ecc_wr"].append((cycle + 1, eline, address[3] & 7, final))
            poisoned = [kinds[w] == "ue" and ((strb >> (8 * w)) & 0xFF) != 0xFF
                        for w in range(8)]
            self._poison(cycle, poisoned)
        self.entry_free[entry] = cycle + 8
        self.merge_free[merge] = cycle + 8

    def _poison(self, wr_cycle, poisoned):
        # A poisoned word is reported with the PHY beat that carries it
        for beat in range(4):
            count = poisoned[2 * beat] + poisoned[2 * beat + 1]
            if count:
                self.expect["poison"].append((wr_cycle + 1 + WRITE_LATENCY + beat, count))

    def scrub(self, errors, stale=True):
        """A scrub: RD into a merge line as an RMW with no byte strobed, then
        a WR of the corrected line only when some word was corrected. With
        stale, the entry first gets admission beats of an earlier line, whose
        strobes and check bytes the scrub must ignore. The scheduler holds one
        scrub at a time, so the RD waits for the end of the previous one."""
        entry, start = self._entry(False, max(self.adm_next, self.scrub_free))
        merge, start = self._merge(start)
        address = self._address()
        eline = self.rng.getrandbits(ECC_LINE_W)
        adm = start
        self.adm_next = adm + 4
        if stale:
            self._admit(adm, entry, 1, self.rng.getrandbits(512),
                        self.rng.getrandbits(64))
        _, read_data, checks = errors.stored_line()
        rd = self._rd_slot(adm + 5)
        self._command(rd, CMD_RD, KIND_SCRUB, entry, 1, eline, merge, address)
        self._set(rd + 1, ecc_rd_bytes=checks)
        self.expect["ecc_rd"].append((rd, eline, address[3] & 7, 0))
        first = self._phy_read(rd, read_data)
        words, kinds, syndromes = decode_line(read_data, checks)
        fixed = int("ce" in kinds)
        uncorr = int("ue" in kinds)
        self._reports(first, kinds, syndromes, address, 0, 1)
        done = first + 3 + DECODE_DELAY + 1
        self.expect["merge"].append((done, merge, fixed))
        self.flights.append((rd, done))
        if not fixed:
            # The scheduler frees the scrub in the cycle of its merge report
            self._set(done, sched_scrub_done=1)
            self.expect["unpin"].append((done + 1, eline))
            self.expect["scrub_done"].append((done + 1, 0, uncorr))
            self.scrub_free = done + 1
            self.entry_free[entry] = done + 8
            self.merge_free[merge] = done + 8
            return fixed, uncorr
        corrected = ecc.line_of(words)
        cycle = self._wr(done + 1, KIND_SCRUB, entry, 1, eline, merge, address, corrected)
        final = 0
        for w, word in enumerate(words):
            check = ecc.encode(word)
            if kinds[w] == "ue":
                check ^= ecc.POISON
            final |= check << (8 * w)
        self.expect["ecc_wr"].append((cycle + 1, eline, address[3] & 7, final))
        self._poison(cycle, [kind == "ue" for kind in kinds])
        # Freed when its last beat leaves the RAM, WL + 3 cycles after the accept,
        # at the write done that the scheduler answers with the free
        self._set(cycle + WRITE_LATENCY + 3, sched_scrub_done=1, sched_scrub_fixed=1)
        self.expect["scrub_done"].append((cycle + WRITE_LATENCY + 4, 1, uncorr))
        self.scrub_free = cycle + WRITE_LATENCY + 4
        self.entry_free[entry] = cycle + 8
        self.merge_free[merge] = cycle + 8
        return fixed, uncorr

    def fill(self):
        entry, start = self._entry(False, self.rd_next)
        address = self._address()
        eline = self.rng.getrandbits(ECC_LINE_W)
        data = self.rng.getrandbits(512)
        cycle = self._rd_slot(start)
        self._command(cycle, CMD_RD, KIND_FILL, entry, self.rng.getrandbits(1), eline, 0, address)
        first = self._phy_read(cycle, data)
        for beat in range(4):
            self.expect["fill"].append(
                (first + beat + PLAIN_DELAY, eline, beat, entry, beat_of(data, beat)))
        self.flights.append((cycle, first + 3 + PLAIN_DELAY))
        self.entry_free[entry] = first + 8

    def mrr(self, latency):
        """An urgent refresh MRR in a free command slot, answered latency cycles
        after it reaches the PHY."""
        cycle = self._cmd_slot(self.rd_next)
        rank = self.rng.getrandbits(1)
        value = self.rng.getrandbits(8)
        self._set(cycle, ref_cmd_valid=1, ref_cmd_urgent=1, ref_cmd=CMD_MRR, ref_cmd_rank=rank,
                  ref_cmd_mrf=8)
        answer = cycle + 1 + latency
        while answer in self.mrr_used:
            answer += 1
        self.mrr_used.add(answer)
        self._set(answer, phy_mrr_valid=1, phy_mrr_value=value)
        self.expect["mrr"].append((answer + 1, value, 0))
        self.flights.append((cycle, answer + 1))

    def traffic(self, errors, count, choices):
        """count steps drawn from choices. A "wb" step is full or partial at random."""
        for _ in range(count):
            choice = self.rng.choice(choices)
            if choice == "read":
                self.read(errors)
            elif choice == "write":
                self.write()
            elif choice == "rmw":
                self.rmw(errors)
            elif choice == "fill":
                self.fill()
            elif choice == "wb":
                self.writeback(self.rng.random() < 0.5)
            elif choice in ("wbpart", "wbfull"):
                self.writeback(choice == "wbfull")
            elif choice == "scrub":
                self.scrub(errors)
            elif choice == "mrr":
                self.mrr(self.rng.randrange(1, 30))
            elif choice == "gap":
                self.gap()
            else:
                raise ValueError(f"no traffic step {choice!r}")

    def gap(self):
        """Every stream idle for a random 20 to 59 cycles."""
        quiet = max(self.rd_next, self.wr_next, self.adm_next, self.copy_next,
                    max(self.entry_free), max(self.merge_free))
        quiet += self.rng.randrange(20, 60)
        self.rd_next = self.wr_next = self.adm_next = self.copy_next = quiet

    def writeback(self, full):
        entry, start = self._entry(False, self.copy_next)
        merge, start = self._merge(start)
        address = self._address()
        copy = start
        self.copy_next = copy + 4
        copy_data = self.rng.getrandbits(512)
        valid = 0xFF if full else self.rng.getrandbits(8)
        for beat in range(4):
            self._set(copy + beat, ecc_copy_valid=1, ecc_copy_merge=merge, ecc_copy_beat=beat,
                      ecc_copy_data=beat_of(copy_data, beat),
                      ecc_copy_sector_valid=(valid >> (2 * beat)) & 3)
        line = copy_data
        earliest = copy + 5
        if not full:
            dram = self.rng.getrandbits(512)
            rd = self._rd_slot(copy + 5)
            self._command(rd, CMD_RD, KIND_WB, entry, self.rng.getrandbits(1), 0, merge, address)
            first = self._phy_read(rd, dram)
            done = first + 3 + DECODE_DELAY + 1
            self.expect["merge"].append((done, merge, 0))
            self.flights.append((rd, done))
            line = 0
            for sector in range(8):
                source = copy_data if (valid >> sector) & 1 else dram
                line |= source & (((1 << 64) - 1) << (64 * sector))
            earliest = done + 1
        cycle = self._wr(earliest, KIND_WB, entry, self.rng.getrandbits(1), 0, merge, address, line)
        self.entry_free[entry] = cycle + 8
        self.merge_free[merge] = cycle + 8


# -----------------------------------------------------------------------------
# Run a scenario and compare every stream
# -----------------------------------------------------------------------------
async def reset_with_clock(dut, write_latency):
    # The asynchronous reset flops react only to an edge of rst_n, so it falls
    # once before the first clock edge.
    for name in INPUTS:
        getattr(dut, name).value = 0
    dut.cfg_wl.value = write_latency
    dut.rst_n.value = 1
    dut.clk.value = 0
    await Timer(2, unit="ns")
    dut.rst_n.value = 0
    await Timer(2, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
    await ClockCycles(dut.clk, 3)
    dut.rst_n.value = 1


async def run(dut, scenario, needs):
    # Every case names the streams it must exercise, so none passes empty.
    for stream in needs:
        planned = scenario.wr_bursts if stream == "wr" else scenario.expect[stream]
        assert planned, f"no {stream} events planned"
    await reset_with_clock(dut, WRITE_LATENCY)

    cycles = scenario.end + 40
    samples = []
    for cycle in range(cycles):
        await RisingEdge(dut.clk)
        planned = scenario.inputs.get(cycle, {})
        for name in INPUTS:
            getattr(dut, name).value = planned.get(name, 0)
        dut.cfg_wl.value = WRITE_LATENCY
        await FallingEdge(dut.clk)
        samples.append({name: int(getattr(dut, name).value) for name in OUTPUTS})

    errors = []
    for stream, (valid, fields) in STREAMS.items():
        seen = [(cycle,) + tuple(sample[f] for f in fields)
                for cycle, sample in enumerate(samples) if sample[valid]]
        expected = sorted(scenario.expect[stream])
        if seen != expected:
            missing = [e for e in expected if e not in seen][:3]
            extra = [s for s in seen if s not in expected][:3]
            errors.append(f"{stream}: {len(seen)} seen, {len(expected)} expected, "
                          f"missing {fmt(missing)}, unexpected {fmt(extra)}")

    beats = [sample["phy_wr_data"] for sample in samples if sample["phy_wr_valid"]]
    bursts = [sum(b << (128 * i) for i, b in enumerate(beats[k:k + 4]))
              for k in range(0, len(beats), 4)]
    wanted = [data for _, data in sorted(scenario.wr_bursts)]
    if bursts != wanted:
        wrong = [k for k, (a, b) in enumerate(zip(bursts, wanted)) if a != b][:3]
        errors.append(f"write data: {len(bursts)} bursts seen, {len(wanted)} expected, "
                      f"first wrong bursts {wrong}")
    assert not errors, "\n".join(errors)
    return samples


def fmt(items):
    return "[" + ", ".join("(" + ", ".join(f"{v:#x}" for v in item) + ")" for item in items) + "]"


# -----------------------------------------------------------------------------
# Cases
# -----------------------------------------------------------------------------
@cocotb.test()
async def dfi_encode_writes(dut):
    scenario = Scenario(random.Random(11))
    for _ in range(64):
        scenario.write()
    await run(dut, scenario, ("ecc_wr", "wr"))


@cocotb.test()
async def dfi_decode_reads(dut):
    _, errors, scenario = error_scenario(12, ["none", "one", "one", "two", "poison"])
    for _ in range(48):
        scenario.read(errors)
    assert errors.single_used == set(range(72)), "not every bit position was flipped"
    assert scenario.expect["ue"] and scenario.expect["ce"], "no error reports planned"
    await run(dut, scenario, ("ret", "ecc_rd", "ce", "ue"))


@cocotb.test()
async def dfi_poison_reads(dut):
    _, errors, scenario = error_scenario(13, ["poison"])
    for _ in range(8):
        scenario.read(errors)
    assert all(item[-1] == 1 for item in scenario.expect["ret"]), "poison must decode as UE"
    await run(dut, scenario, ("ret", "ue"))


@cocotb.test()
async def dfi_rmw_merge(dut):
    _, errors, scenario = error_scenario(14, ["none", "none", "one", "two", "poison"])
    for _ in range(40):
        scenario.rmw(errors)
    await run(dut, scenario, ("ecc_rd", "ecc_wr", "merge", "ce", "ue", "wr"))


@cocotb.test()
async def dfi_rmw_covered_errors(dut):
    # Every word uncorrectable, so words fully covered by the strobes must be
    # rewritten clean and every other word poisoned.
    rng, errors, scenario = error_scenario(15, ["two", "poison"])
    for _ in range(24):
        strb = 0
        for word in range(8):
            cover = rng.choice(["full", "part", "none"])
            if cover == "full":
                strb |= 0xFF << (8 * word)
            elif cover == "part":
                strb |= rng.randrange(1, 0xFF) << (8 * word)
        if strb == FULL_STRB:
            strb ^= 1
        scenario.rmw(errors, strb=strb)
    await run(dut, scenario, ("ecc_wr", "merge", "ue", "wr"))


@cocotb.test()
async def dfi_scrub_lines(dut):
    # Lines with corrected, uncorrectable and clean words, each scrub on an
    # entry holding the strobes and check bytes of an earlier line
    rng = random.Random(31)
    errors = ErrorSource(rng, ["none", "none", "none", "one", "two", "poison"])
    single = ErrorSource(rng, ["none", "none", "none", "one"])
    clean = ErrorSource(rng, ["none"])
    scenario = Scenario(rng)
    outcomes = set()
    for _ in range(48):
        outcomes.add(scenario.scrub(rng.choice([clean, single, errors, errors])))
    assert outcomes == {(0, 0), (0, 1), (1, 0), (1, 1)}, f"outcomes planned {outcomes}"
    await run(dut, scenario, ("ecc_rd", "ecc_wr", "merge", "ce", "ue", "wr", "poison",
                              "scrub_done", "unpin"))


@cocotb.test()
async def dfi_scrub_clean(dut):
    # No error anywhere, so no scrub writes and every one gives back its pin
    _, errors, scenario = error_scenario(32, ["none"])
    for _ in range(16):
        assert scenario.scrub(errors) == (0, 0)
    assert not scenario.wr_bursts
    await run(dut, scenario, ("ecc_rd", "merge", "scrub_done", "unpin"))


@cocotb.test()
async def dfi_scrub_uncorrectable_only(dut):
    # Only uncorrectable words, which a scrub reports and leaves unwritten
    _, errors, scenario = error_scenario(33, ["none", "two", "poison"])
    for _ in range(16):
        fixed, uncorr = scenario.scrub(errors)
        assert not fixed
    assert not scenario.wr_bursts and not scenario.expect["poison"]
    await run(dut, scenario, ("ecc_rd", "merge", "ue", "scrub_done", "unpin"))


@cocotb.test()
async def dfi_scrub_mixed_traffic(dut):
    # Scrubs between reads, writes, RMWs, fills and write-backs
    _, errors, scenario = error_scenario(34, ["none", "none", "one", "two", "poison"])
    scenario.traffic(errors, 80, ["read", "write", "rmw", "fill", "wb", "scrub", "scrub"])
    await run(dut, scenario, ("ret", "ecc_rd", "ecc_wr", "merge", "ce", "ue", "wr", "poison",
                              "scrub_done", "unpin"))


@cocotb.test()
async def dfi_fill_beats(dut):
    scenario = Scenario(random.Random(16))
    for _ in range(32):
        scenario.fill()
    await run(dut, scenario, ("fill",))


@cocotb.test()
async def dfi_writeback_lines(dut):
    scenario = Scenario(random.Random(17))
    for index in range(32):
        scenario.writeback(full=(index % 3 == 0))
    await run(dut, scenario, ("merge", "wr"))


@cocotb.test()
async def dfi_mixed_ecc_traffic(dut):
    _, errors, scenario = error_scenario(18, ["none", "none", "one", "two"])
    scenario.traffic(errors, 160,
                     ["read", "read", "write", "rmw", "rmw", "fill", "wbpart", "wbfull"])
    await run(dut, scenario, ("ret", "ecc_rd", "ecc_wr", "fill", "merge", "ce", "ue", "wr"))


@cocotb.test()
async def dfi_ecc_off_plain(dut):
    # ECC off: raw data one cycle after the PHY, no check bytes, no reports.
    _, errors, scenario = error_scenario(19, ["none", "one", "two"], ecc_on=False)
    scenario.traffic(errors, 60, ["read", "write", "rmw"])
    assert not scenario.expect["ecc_rd"] and not scenario.expect["ecc_wr"]
    await run(dut, scenario, ("ret", "merge", "wr"))


# -----------------------------------------------------------------------------
# Command sources, CA delay and data in flight
# -----------------------------------------------------------------------------
BANK_CMDS = (CMD_ACT, CMD_PRE, CMD_REFPB)
# Commands of the direct sequencer path, training entry and exit included
SEQ_CMDS = (CMD_MRW, CMD_PREA, CMD_CBTENTER, CMD_CBTEXIT)
BUSY_SLACK = 2


def offer_refresh(scenario, offer, cycle, share):
    rng = scenario.rng
    if rng.random() < share:
        urgent = rng.getrandbits(1)
        offer["ref"] = dict(cmd=rng.choice((CMD_REFPB, CMD_MRW, CMD_PREA, CMD_ZQSTART)),
                            rank=rng.getrandbits(1), bank=rng.getrandbits(3), row=0,
                            mrf=rng.randrange(8), mrv=rng.getrandbits(8), urgent=urgent)
        scenario._set(cycle, ref_cmd_valid=1, ref_cmd_urgent=urgent,
                      ref_cmd=offer["ref"]["cmd"], ref_cmd_rank=offer["ref"]["rank"],
                      ref_cmd_bank=offer["ref"]["bank"], ref_cmd_mrf=offer["ref"]["mrf"],
                      ref_cmd_mrv=offer["ref"]["mrv"])


def offer_scheduler(scenario, offer, cycle, share):
    rng = scenario.rng
    if rng.random() < share:
        offer["sched"] = dict(cmd=rng.choice((CMD_ACT, CMD_PRE)), rank=rng.getrandbits(1),
                              bank=rng.getrandbits(3), row=rng.getrandbits(16), mrf=0, mrv=0)
        scenario._set(cycle, sched_cmd_valid=1, sched_cmd=offer["sched"]["cmd"],
                      sched_cmd_rank=offer["sched"]["rank"],
                      sched_cmd_bank=offer["sched"]["bank"],
                      sched_cmd_row=offer["sched"]["row"],
                      sched_cmd_col=rng.getrandbits(5), sched_cmd_entry=rng.randrange(24))


def accepted_source(offer):
    """Source accepted from one cycle's offers: sequencer, urgent refresh,
    tracker, scheduler, then other refresh."""
    ref = offer.get("ref")
    if "seq" in offer:
        return "seq"
    if ref is not None and ref["urgent"]:
        return "ref"
    if "drift" in offer:
        return "drift"
    if "sched" in offer:
        return "sched"
    if ref is not None:
        return "ref"
    return None


def plan_load_and_training(scenario, cycle, loads, training, rank):
    """Random timing loads, and training of one rank switched on and off."""
    rng = scenario.rng
    if cycle > 2 and rng.random() < 0.03:
        scenario._set(cycle, fsw_tim_load=1)
        loads.add(cycle)
    if cycle > 4 and rng.random() < 0.04:
        training = not training
        rank = rng.getrandbits(1)
    return training, rank


def check_training_counts(dut, loads, counts, errors):
    dut._log.info(f"training cycles per rank and loads while training: {dict(counts)}")
    assert len(loads) > 40
    assert min(counts["rank0"], counts["rank1"]) > 300, dict(counts)
    assert counts["load while training"] > 5, dict(counts)
    assert not errors, "\n".join(errors[:10])


def source_plan(scenario, first, last):
    """Random commands from every source, and the accepted source of each
    cycle by the priority order: sequencer, urgent refresh, scheduler, other
    refresh."""
    rng = scenario.rng
    chosen = {}
    for cycle in range(first, last):
        offer = {}
        if rng.random() < 0.15:
            offer["seq"] = dict(cmd=rng.choice(SEQ_CMDS), rank=rng.getrandbits(1),
                                bank=0, row=0, mrf=rng.randrange(8), mrv=rng.getrandbits(8))
            scenario._set(cycle, seq_cmd_valid=1, seq_cmd=offer["seq"]["cmd"],
                          seq_cmd_rank=offer["seq"]["rank"], seq_cmd_mrf=offer["seq"]["mrf"],
                          seq_cmd_mrv=offer["seq"]["mrv"])
        offer_refresh(scenario, offer, cycle, 0.4)
        offer_scheduler(scenario, offer, cycle, 0.5)
        pick = accepted_source(offer)
        chosen[cycle] = (pick, offer.get(pick))
    return chosen


def check_sources(samples, chosen):
    errors = []
    counts = defaultdict(int)
    for cycle, (pick, command) in sorted(chosen.items()):
        now, after = samples[cycle], samples[cycle + 1]
        counts[pick] += 1
        if now["dfi_ref_accept"] != int(pick == "ref"):
            errors.append(f"cycle {cycle}: dfi_ref_accept {now['dfi_ref_accept']}, source {pick}")
        if now["dfi_sched_accept"] != int(pick == "sched"):
            errors.append(f"cycle {cycle}: dfi_sched_accept {now['dfi_sched_accept']}, "
                          f"source {pick}")
        if after["phy_cmd_valid"] != int(pick is not None):
            errors.append(f"cycle {cycle + 1}: phy_cmd_valid {after['phy_cmd_valid']}, "
                          f"source {pick}")
        if pick is None:
            continue
        cmd = command["cmd"]
        fields = [("phy_cmd", cmd), ("phy_cmd_rank", command["rank"])]
        if cmd in BANK_CMDS:
            fields.append(("phy_cmd_bank", command["bank"]))
        if cmd == CMD_ACT:
            fields.append(("phy_cmd_row", command["row"]))
        if cmd == CMD_MRW:
            fields += [("phy_cmd_mrf", command["mrf"]), ("phy_cmd_mrv", command["mrv"])]
        for name, value in fields:
            if after[name] != value:
                errors.append(f"cycle {cycle + 1}: {name} {after[name]:#x}, {pick} gave {value:#x}")
    return errors, counts


@cocotb.test()
async def dfi_command_sources(dut):
    rng = random.Random(21)
    scenario = Scenario(rng)
    chosen = source_plan(scenario, 10, 2010)
    samples = await run(dut, scenario, ())
    errors, counts = check_sources(samples, chosen)
    dut._log.info(f"accepted per source: {dict(counts)}")
    mrw_ref = sum(1 for pick, command in chosen.values()
                  if pick == "ref" and command["cmd"] == CMD_MRW)
    assert mrw_ref > 50, f"only {mrw_ref} refresh MRWs accepted"
    assert all(counts[name] > 100 for name in ("seq", "ref", "sched", None)), dict(counts)
    cbt = {cmd: sum(1 for pick, command in chosen.values()
                    if pick == "seq" and command["cmd"] == cmd)
           for cmd in (CMD_CBTENTER, CMD_CBTEXIT)}
    assert min(cbt.values()) > 30, f"CBT commands accepted {cbt}"
    assert not errors, "\n".join(errors[:10])


@cocotb.test()
async def dfi_ca_delay(dut):
    # The taps are zero from reset and take the CA_DELAY fields of the cycle
    # in which fsw_tim_load is high, from the next cycle on.
    rng = random.Random(22)
    scenario = Scenario(rng)
    loads = {2}
    for cycle in range(0, 600):
        scenario._set(cycle, cfg_ca_delay=rng.getrandbits(12))
        if cycle > 2 and rng.random() < 0.05:
            scenario._set(cycle, fsw_tim_load=1)
            loads.add(cycle)
    samples = await run(dut, scenario, ())
    taps = (0, 0)
    errors = []
    for cycle, sample in enumerate(samples):
        seen = (sample["phy_ca_delay0"], sample["phy_ca_delay1"])
        if seen != taps:
            errors.append(f"cycle {cycle}: taps {seen}, expected {taps}")
        if cycle in loads:
            value = scenario.inputs[cycle]["cfg_ca_delay"]
            taps = (value & 0x3F, value >> 6)
    assert len(loads) > 20
    assert not errors, "\n".join(errors[:10])


@cocotb.test()
async def dfi_ca_delay_training(dut):
    # While cat_delay_valid is high the tap of rank fsw_cat_rank is cat_delay
    # from the next cycle on, and the other rank keeps its loaded tap. When it
    # falls both taps show the last load again, including a load made while
    # training held the rank.
    rng = random.Random(24)
    scenario = Scenario(rng)
    loads = {2}
    training = False
    rank = 0
    for cycle in range(0, 3000):
        scenario._set(cycle, cfg_ca_delay=rng.getrandbits(12))
        training, rank = plan_load_and_training(scenario, cycle, loads, training, rank)
        if training:
            scenario._set(cycle, cat_delay_valid=1, fsw_cat_rank=rank,
                          cat_delay=rng.getrandbits(6) if rng.random() < 0.3 else cycle % 64)
        elif rng.random() < 0.5:
            scenario._set(cycle, fsw_cat_rank=rng.getrandbits(1), cat_delay=rng.getrandbits(6))
    samples = await run(dut, scenario, ())
    loaded = [0, 0]
    taps = (0, 0)
    errors = []
    counts = defaultdict(int)
    for cycle, sample in enumerate(samples):
        seen = (sample["phy_ca_delay0"], sample["phy_ca_delay1"])
        if seen != taps:
            errors.append(f"cycle {cycle}: taps {seen}, expected {taps}")
        planned = scenario.inputs.get(cycle, {})
        if cycle in loads:
            value = planned["cfg_ca_delay"]
            loaded = [value & 0x3F, value >> 6]
        taps = list(loaded)
        if planned.get("cat_delay_valid", 0):
            taps[planned["fsw_cat_rank"]] = planned["cat_delay"]
            counts[f"rank{planned['fsw_cat_rank']}"] += 1
            counts["load while training"] += cycle in loads
        taps = tuple(taps)
    check_training_counts(dut, loads, counts, errors)


@cocotb.test()
async def dfi_data_busy(dut):
    # Busy from the cycle after each RD, WR or MRR until its last PHY beat,
    # return or merge, and low again soon after the last of them.
    rng = random.Random(23)
    errors_src = ErrorSource(rng, ["none", "one", "two"])
    scenario = Scenario(rng)
    scenario.traffic(errors_src, 120, ["read", "write", "rmw", "fill", "wb", "mrr", "gap"])
    samples = await run(dut, scenario, ("ret", "fill", "merge", "mrr", "wr"))
    must = set()
    may = set()
    for start, last in scenario.flights:
        must.update(range(start + 1, last + 1))
        may.update(range(start + 1, last + 1 + BUSY_SLACK))
    busy = {cycle for cycle, sample in enumerate(samples) if sample["dfi_data_busy"]}
    low = sorted(must - busy)
    stuck = sorted(busy - may)
    quiet = len(samples) - len(may)
    dut._log.info(f"{len(scenario.flights)} commands, {len(must)} cycles in flight, "
                  f"{quiet} cycles quiet")
    assert quiet > 500, "too few quiet cycles"
    assert not low, f"busy low in flight at cycles {low[:10]}"
    assert not stuck, f"busy high with nothing in flight at cycles {stuck[:10]}"


# -----------------------------------------------------------------------------
# Admission bus between lines
# -----------------------------------------------------------------------------
IDLE_NOISE = {"sched_adm_entry": 5, "sched_adm_ecc": 1, "sched_adm_merge": 3,
              "arb_beat_index": 2, "arb_beat_data": 128, "arb_beat_strb": 16}


@cocotb.test()
async def dfi_rmw_merge_idle_bus(dut):
    # Each merge falls while the admission bus is idle, and the idle bus
    # carries random entry, beat, data and strobes. Only the valids qualify
    # these fields, so the check bytes of every merged line must still match.
    rng, errors, scenario = error_scenario(16, ["none", "none", "one", "two", "poison"])
    for _ in range(32):
        scenario.rmw(errors)
        quiet = max(scenario.rd_next, scenario.wr_next, scenario.adm_next,
                    max(scenario.entry_free), max(scenario.merge_free))
        scenario.rd_next = scenario.wr_next = scenario.adm_next = quiet + rng.randrange(2, 12)
    noisy = 0
    for cycle in range(scenario.end + 40):
        planned = scenario.inputs[cycle]
        if planned.get("arb_beat_valid") or planned.get("sched_adm_valid"):
            continue
        for name, width in IDLE_NOISE.items():
            planned[name] = rng.getrandbits(width)
        noisy += 1
    assert noisy > 200, "too few idle cycles on the admission bus"
    await run(dut, scenario, ("ecc_rd", "ecc_wr", "merge", "wr"))


# -----------------------------------------------------------------------------
# Column commands
# -----------------------------------------------------------------------------
@cocotb.test()
async def dfi_column_fields(dut):
    # Every RD and WR of the scheduler reaches the PHY a cycle after its
    # accept with the command, rank, bank and column it was offered.
    rng = random.Random(17)
    errors_src = ErrorSource(rng, ["none", "none", "one"])
    scenario = Scenario(rng)
    scenario.traffic(errors_src, 48, ["read", "write", "rmw"])
    samples = await run(dut, scenario, ("ret", "ecc_wr", "wr"))
    offered = [(cycle, planned) for cycle, planned in sorted(scenario.inputs.items())
               if planned.get("sched_cmd_valid")]
    errors = []
    for cycle, planned in offered:
        now, after = samples[cycle], samples[cycle + 1]
        if not now["dfi_sched_accept"] or not after["phy_cmd_valid"]:
            errors.append(f"cycle {cycle}: scheduler command not accepted")
            continue
        for phy, sched in (("phy_cmd", "sched_cmd"), ("phy_cmd_rank", "sched_cmd_rank"),
                           ("phy_cmd_bank", "sched_cmd_bank"), ("phy_cmd_col", "sched_cmd_col")):
            if after[phy] != planned.get(sched, 0):
                errors.append(f"cycle {cycle + 1}: {phy} {after[phy]:#x}, "
                              f"scheduler gave {planned.get(sched, 0):#x}")
    columns = {planned.get("sched_cmd_col", 0) for _, planned in offered}
    assert len(offered) >= 48, f"only {len(offered)} column commands"
    assert len(columns) > 16, f"only {len(columns)} distinct columns"
    assert not errors, "\n".join(errors[:10])


# -----------------------------------------------------------------------------
# DQ training commands and tracker source
# -----------------------------------------------------------------------------
def fifo_line(seed):
    """The FIFO pattern line of a seed, word i at bits 16i + 15 to 16i."""
    word = (seed << 8) | (~seed & 0xFF)
    line = 0
    for index in range(32):
        line |= word << (16 * index)
        word = (word >> 1) ^ (FIFO_TAPS if word & 1 else 0)
    return line


class TrainScenario(Scenario):
    def __init__(self, rng, ecc_on=True):
        super().__init__(rng, ecc_on)
        self.mrr_last = 0
        self.fifo_writes = 0
        self.train_reads = 0
        self.mrr_src_count = [0, 0]

    def wr_fifo(self):
        """A WR_FIFO of the trainer on the sequencer path, with a random seed."""
        seed = self.rng.getrandbits(8)
        rank = self.rng.getrandbits(1)
        cycle = self._wr_slot(self.wr_next)
        self._set(cycle, seq_cmd_valid=1, seq_cmd=CMD_MPC, seq_cmd_rank=rank,
                  seq_cmd_mrf=MPC_WR_FIFO, seq_cmd_mrv=seed)
        self.wr_bursts.append((cycle, fifo_line(seed)))
        self.flights.append((cycle, cycle + 1 + WRITE_LATENCY + 3))
        self.fifo_writes += 1

    def train_read(self):
        """A RDDQ_CAL or RD_FIFO whose line goes to the trainer alone, even
        when its bytes look like ECC errors."""
        op = self.rng.choice((MPC_RDDQ_CAL, MPC_RD_FIFO))
        cycle = self._rd_slot(self.rd_next)
        self._set(cycle, seq_cmd_valid=1, seq_cmd=CMD_MPC, seq_cmd_rank=self.rng.getrandbits(1),
                  seq_cmd_mrf=op, seq_cmd_mrv=self.rng.getrandbits(8))
        self._set(cycle + 1, ecc_rd_bytes=self.rng.getrandbits(64))
        data = self.rng.getrandbits(512)
        first = self._phy_read(cycle, data)
        for beat in range(4):
            self.expect["train"].append((first + beat + PLAIN_DELAY, beat_of(data, beat)))
        self.flights.append((cycle, first + 3 + PLAIN_DELAY))
        self.train_reads += 1

    def mrr_source(self, src):
        """An MRR of refresh (urgent) or of the tracker, answered in MRR order."""
        cycle = self._cmd_slot(self.rd_next)
        rank = self.rng.getrandbits(1)
        value = self.rng.getrandbits(8)
        if src:
            self._set(cycle, drift_cmd_valid=1, drift_cmd=CMD_MRR, drift_cmd_rank=rank,
                      drift_cmd_mrf=self.rng.choice((MRF_OSC_LO, MRF_OSC_HI)))
        else:
            self._set(cycle, ref_cmd_valid=1, ref_cmd_urgent=1, ref_cmd=CMD_MRR,
                      ref_cmd_rank=rank, ref_cmd_mrf=8)
        answer = max(cycle + 1 + self.rng.randrange(1, 30), self.mrr_last + 1)
        self.mrr_last = answer
        self._set(answer, phy_mrr_valid=1, phy_mrr_value=value)
        self.expect["mrr"].append((answer + 1, value, src))
        self.flights.append((cycle, answer + 1))
        self.mrr_src_count[src] += 1


@cocotb.test()
async def dfi_mpc_fifo_writes(dut):
    # WR_FIFO lines among host writes: each leaves at WL after its command
    # with the FIFO pattern of its seed, computed here, and frees no entry.
    rng = random.Random(31)
    scenario = TrainScenario(rng)
    for _ in range(60):
        if rng.random() < 0.5:
            scenario.wr_fifo()
        else:
            scenario.write()
    samples = await run(dut, scenario, ("wr", "ecc_wr"))
    writes = len(scenario.wr_bursts) - scenario.fifo_writes
    done = sum(sample["dfi_wr_done_valid"] for sample in samples)
    assert scenario.fifo_writes > 20, scenario.fifo_writes
    assert done == writes, f"{done} write dones for {writes} host WRs"


@cocotb.test()
async def dfi_mpc_train_reads(dut):
    # RDDQ_CAL and RD_FIFO among ECC reads with errors: their beats reach only
    # the trainer output, and no report, return, fill or merge comes of them.
    rng, errors, scenario = error_scenario(32, ["none", "one", "two"], TrainScenario)
    for _ in range(80):
        choice = rng.random()
        if choice < 0.45:
            scenario.train_read()
        elif choice < 0.75:
            scenario.read(errors)
        elif choice < 0.9:
            scenario.rmw(errors)
        else:
            scenario.wr_fifo()
    await run(dut, scenario, ("train", "ret", "ce", "ue", "merge", "wr"))
    assert scenario.train_reads > 25, scenario.train_reads


@cocotb.test()
async def dfi_mrr_sources(dut):
    # Refresh and tracker MRRs interleaved: every response carries the source
    # of its MRR, in MRR order.
    rng, errors, scenario = error_scenario(33, ["none"], TrainScenario)
    for _ in range(150):
        if rng.random() < 0.8:
            scenario.mrr_source(rng.getrandbits(1))
        else:
            scenario.read(errors)
    await run(dut, scenario, ("mrr", "ret"))
    assert min(scenario.mrr_src_count) > 40, scenario.mrr_src_count


OSC_OPS = (MPC_OSC_START, MPC_OSC_STOP)
DRIFT_CMDS = ((CMD_MPC, MPC_OSC_START), (CMD_MPC, MPC_OSC_STOP), (CMD_MRR, MRF_OSC_LO),
              (CMD_MRR, MRF_OSC_HI))


def tracker_plan(scenario, first, last):
    """Random commands from every source and the tracker, MPC oscillator
    commands among the sequencer's, and the accepted source of each cycle:
    sequencer, urgent refresh, the tracker, scheduler, then other refresh.
    MRRs are left out, because their responses are not planned here."""
    rng = scenario.rng
    chosen = {}
    for cycle in range(first, last):
        offer = {}
        if rng.random() < 0.12:
            cmd = rng.choice(SEQ_CMDS + (CMD_MPC,))
            mrf = rng.choice(OSC_OPS) if cmd == CMD_MPC else rng.randrange(8)
            offer["seq"] = dict(cmd=cmd, rank=rng.getrandbits(1), bank=0, row=0, mrf=mrf,
                                mrv=rng.getrandbits(8))
            scenario._set(cycle, seq_cmd_valid=1, seq_cmd=cmd, seq_cmd_rank=offer["seq"]["rank"],
                          seq_cmd_mrf=mrf, seq_cmd_mrv=offer["seq"]["mrv"])
        offer_refresh(scenario, offer, cycle, 0.3)
        offer_scheduler(scenario, offer, cycle, 0.35)
        if rng.random() < 0.5:
            cmd, mrf = rng.choice(DRIFT_CMDS[:2])
            offer["drift"] = dict(cmd=cmd, rank=rng.getrandbits(1), bank=0, row=0, mrf=mrf,
                                  mrv=0)
            scenario._set(cycle, drift_cmd_valid=1, drift_cmd=cmd,
                          drift_cmd_rank=offer["drift"]["rank"], drift_cmd_mrf=mrf)
        pick = accepted_source(offer)
        chosen[cycle] = (pick, offer.get(pick))
    return chosen


@cocotb.test()
async def dfi_tracker_source(dut):
    # The tracker is accepted after the sequencer and urgent refresh and
    # ahead of the scheduler and other refresh, and its MPC and the
    # sequencer's reach the PHY by name with their operation on the field
    # name.
    rng = random.Random(34)
    scenario = TrainScenario(rng)
    chosen = tracker_plan(scenario, 10, 2510)
    samples = await run(dut, scenario, ())
    errors, counts = check_sources(samples, chosen)
    for cycle, (pick, command) in sorted(chosen.items()):
        now, after = samples[cycle], samples[cycle + 1]
        if now["dfi_drift_accept"] != int(pick == "drift"):
            errors.append(f"cycle {cycle}: dfi_drift_accept {now['dfi_drift_accept']}, "
                          f"source {pick}")
        if pick is not None and command["cmd"] == CMD_MPC:
            counts["mpc"] += 1
            if after["phy_cmd_mrf"] != command["mrf"] or now["dfi_acc_mrf"] != command["mrf"]:
                errors.append(f"cycle {cycle}: MPC operation {after['phy_cmd_mrf']}, "
                              f"{pick} gave {command['mrf']}")
    dut._log.info(f"accepted per source: {dict(counts)}")
    assert all(counts[name] > 100 for name in ("seq", "ref", "sched", "drift", "mpc")), \
        dict(counts)
    assert not errors, "\n".join(errors[:10])


# -----------------------------------------------------------------------------
# Lane delay registers
# -----------------------------------------------------------------------------
LANE_PORTS = (("wl", "cfg_lane_wl", "dqt_lane_wl_delay", "phy_lane_wl_delay", 12),
              ("wr", "cfg_lane_wr", "dqt_lane_wr_delay", "phy_lane_wr_delay", 12),
              ("rd", "cfg_lane_rd", "dqt_lane_rd_delay", "phy_lane_rd_delay", 12),
              ("vref", "cfg_lane_rd_vref", "dqt_lane_rd_vref", "phy_lane_rd_vref", 14))


@cocotb.test()
async def dfi_lane_delays(dut):
    # Every lane port is zero from reset, takes its cfg field at each load
    # from the next cycle on, and shows the trainer's fields for the rank
    # under training while dqt_lane_valid is high, returning to the last
    # load when it falls.
    rng = random.Random(35)
    scenario = TrainScenario(rng)
    loads = {2}
    training = False
    rank = 0
    for cycle in range(0, 3000):
        values = {cfg: rng.getrandbits(2 * width) for _, cfg, _, _, width in LANE_PORTS}
        scenario._set(cycle, **values)
        training, rank = plan_load_and_training(scenario, cycle, loads, training, rank)
        fields = {dqt: rng.getrandbits(width) for _, _, dqt, _, width in LANE_PORTS}
        if training:
            scenario._set(cycle, dqt_lane_valid=1, fsw_dqt_rank=rank, **fields)
        elif rng.random() < 0.5:
            scenario._set(cycle, fsw_dqt_rank=rng.getrandbits(1), **fields)
    samples = await run(dut, scenario, ())
    loaded = {name: 0 for name, *_ in LANE_PORTS}
    shown = dict(loaded)
    errors = []
    counts = defaultdict(int)
    for cycle, sample in enumerate(samples):
        for name, _, _, port, _ in LANE_PORTS:
            if sample[port] != shown[name]:
                errors.append(f"cycle {cycle}: {port} {sample[port]:#x}, expected {shown[name]:#x}")
        planned = scenario.inputs.get(cycle, {})
        for name, cfg, dqt, _, width in LANE_PORTS:
            if cycle in loads:
                loaded[name] = planned[cfg]
            value = loaded[name]
            if planned.get("dqt_lane_valid", 0):
                r = planned["fsw_dqt_rank"]
                mask = ((1 << width) - 1) << (width * r)
                value = (value & ~mask) | (planned[dqt] << (width * r))
            shown[name] = value
        if planned.get("dqt_lane_valid", 0):
            counts[f"rank{planned['fsw_dqt_rank']}"] += 1
            counts["load while training"] += cycle in loads
    check_training_counts(dut, loads, counts, errors)


# -----------------------------------------------------------------------------
# Update window and write holds, against a reacting scheduler and tracker
# -----------------------------------------------------------------------------
class WindowBench:
    """A scheduler that keeps offering each WR until it is accepted, and may
    offer ACT or PRE instead while the WR's rank is held, beside a tracker
    that opens update windows and answers their done pulse."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.wl = WRITE_LATENCY
        self.errors = []
        self.wr_data = []
        self.accepted_wr = []
        self.last_wr = [None, None]
        self.window = None
        self.windows = []
        self.delay = [0, 0]
        self.pending_delay = None
        self.drift_en = 0
        self.armed = 0
        self.measured = [0, 0]
        self.lane_cfg = 0
        self.counts = defaultdict(int)
        self.beats = []
        self.stale = 0
        self.stale_hold = False
        self.stale_seen = False
        self.stale_plan = None

    def error(self, text):
        if len(self.errors) < 20:
            self.errors.append(f"cycle {self.cycle}: {text}")

    async def start(self):
        await reset_with_clock(self.dut, self.wl)
        await self.load()

    def hold(self, rank, drive=None):
        window = self.window is not None and self.window["rank"] == rank and \
            self.window["req"] is not None
        limit = drive is not None and (drive.get("drift_limit", 0) or
                                       drive.get("chan_peer_limit", 0))
        return window or (self.armed and self.drift_en and not self.measured[rank]) or \
            bool(limit) or self.stale_hold

    def _stale_next(self, drive):
        # A limit of either channel holds every WR until a load, or until
        # STALE reads 0 after it has read 1 during the hold.
        limit = drive.get("drift_limit", 0) or drive.get("chan_peer_limit", 0)
        if drive.get("fsw_tim_load", 0):
            if self.stale_hold:
                self.counts["limit hold ended by load"] += 1
            self.stale_hold = False
            self.stale_seen = False
        elif limit:
            self.stale_hold = True
        elif self.stale_hold and self.stale_seen and not self.stale:
            self.counts["limit hold ended by clear"] += 1
            self.stale_hold = False
            self.stale_seen = False
        elif self.stale_hold and self.stale:
            self.stale_seen = True

    async def step(self, drive):
        """One cycle with the inputs of drive, then the checks of its outputs."""
        dut = self.dut
        await RisingEdge(dut.clk)
        self.cycle += 1
        if self.stale_plan is not None:
            self.stale_plan(self, drive)
        for name in INPUTS:
            getattr(dut, name).value = drive.get(name, 0)
        dut.cfg_dq_stale.value = self.stale
        dut.cfg_wl.value = self.wl
        dut.cfg_drift_en.value = self.drift_en
        dut.drift_measured.value = self.measured[0] | (self.measured[1] << 1)
        dut.cfg_lane_wr.value = self.lane_cfg
        window = self.window
        if window is not None and window["req"] is not None:
            dut.drift_upd_req.value = 1
            dut.drift_upd_rank.value = window["rank"]
            dut.drift_upd_delay.value = window["delay"]
        await FallingEdge(dut.clk)
        out = {name: int(getattr(dut, name).value) for name in (
            "dfi_sched_accept", "dfi_upd_done", "dfi_wr_hold", "phy_lane_wr_delay",
            "phy_wr_valid", "phy_wr_data", "dfi_wr_done_valid", "dfi_ref_accept")}
        self._check(drive, out)
        self._stale_next(drive)
        return out

    def _check(self, drive, out):
        cycle = self.cycle
        hold = int(self.hold(0, drive)) | (int(self.hold(1, drive)) << 1)
        if out["dfi_wr_hold"] != hold:
            self.error(f"dfi_wr_hold {out['dfi_wr_hold']}, expected {hold}")
        if out["phy_wr_valid"]:
            self.beats.append(out["phy_wr_data"])
        sched = drive.get("sched_cmd_valid", 0)
        if sched and drive["sched_cmd"] == CMD_WR:
            rank = drive["sched_cmd_rank"]
            if out["dfi_sched_accept"] and self.hold(rank, drive):
                self.error(f"WR to held rank {rank} accepted")
            if not out["dfi_sched_accept"] and not self.hold(rank, drive):
                self.error(f"WR to rank {rank} refused without a hold")
            if not out["dfi_sched_accept"] and self.stale_hold:
                self.counts["wr held by limit"] += 1
            if out["dfi_sched_accept"]:
                self.last_wr[rank] = cycle
                self.accepted_wr.append(drive["entry_data"])
                self.counts["wr"] += 1
                last = self.windows[-1] if self.windows else None
                if last is not None and last["done"] == cycle - 1 and last["rank"] == rank:
                    self.counts["resumed at once"] += 1
        elif sched:
            if not out["dfi_sched_accept"]:
                self.error(f"command {drive['sched_cmd']} refused")
            elif any(self.hold(r, drive) for r in (0, 1)):
                self.counts["other during hold"] += 1
        # Window done and the delay change
        expected = list(self.delay)
        window = self.window
        if window is not None and window["req"] is not None:
            last = self.last_wr[window["rank"]]
            tail = -1 if last is None else last + 1 + self.wl + 3
            due = max(window["req"], tail + 1) + 1
            if out["dfi_upd_done"]:
                if cycle != due:
                    self.error(f"done at {cycle}, expected {due} (request {window['req']}, "
                               f"last beat {tail})")
                expected[window["rank"]] = window["delay"]
                self.delay = list(expected)
                window["done"] = cycle
                window["req"] = None
                self.windows.append(window)
            elif cycle >= due:
                self.error(f"no done by {due}")
        elif out["dfi_upd_done"]:
            self.error("done without a window")
        shown = expected[0] | (expected[1] << 12)
        if out["phy_lane_wr_delay"] != shown:
            self.error(f"write delay {out['phy_lane_wr_delay']:#x}, expected {shown:#x}")

    async def idle(self, count):
        for _ in range(count):
            await self.step({})

    async def load(self, drift_en=None):
        """A timing load, with DRIFT_EN changed in the load cycle when given."""
        self.lane_cfg = self.rng.getrandbits(24)
        await self.idle(self.wl + 12)
        if drift_en is not None:
            self.drift_en = drift_en
        await self.step({"fsw_tim_load": 1})
        self.armed = self.drift_en
        self.measured = [0, 0]
        self.delay = [self.lane_cfg & 0xFFF, self.lane_cfg >> 12]
        await self.idle(2)

    async def admit(self, lines):
        data = []
        for entry in range(lines):
            line = self.rng.getrandbits(512)
            data.append(line)
            for beat in range(4):
                drive = dict(arb_beat_valid=1, arb_beat_index=beat,
                             arb_beat_data=beat_of(line, beat), arb_beat_strb=0xFFFF)
                if beat == 0:
                    drive.update(sched_adm_valid=1, sched_adm_entry=entry)
                await self.step(self._tracker(drive))
        return data

    def _tracker(self, drive):
        """Open a window now and then, and drop it the cycle after its done."""
        window = self.window
        if window is not None and window["req"] is None:
            self.window = None
        elif window is None and self.rng.random() < self.window_chance:
            self.window = dict(rank=self.rng.getrandbits(1), delay=self.rng.getrandbits(12),
                               req=self.cycle + 1)
            self.counts["windows"] += 1
        return drive

    async def writes(self, data, measure_at=None, first=0):
        """Each line's WR from entry first on offered until accepted, four
        cycles apart at least."""
        for entry, line in enumerate(data[first:], first):
            rank = self.rng.getrandbits(1)
            while True:
                if measure_at is not None and self.cycle >= measure_at[0]:
                    self.measured[measure_at[1]] = 1
                if self.hold(rank) and self.rng.random() < 0.5:
                    drive = dict(sched_cmd_valid=1, sched_cmd=self.rng.choice((CMD_ACT, CMD_PRE)),
                                 sched_cmd_rank=rank, sched_cmd_bank=self.rng.getrandbits(3))
                    await self.step(self._tracker(drive))
                    continue
                drive = dict(sched_cmd_valid=1, sched_cmd=CMD_WR, sched_cmd_kind=KIND_WRITE,
                             sched_cmd_entry=entry, sched_cmd_rank=rank,
                             sched_cmd_bank=self.rng.getrandbits(3),
                             sched_cmd_col=self.rng.getrandbits(5), entry_data=line)
                out = await self.step(self._tracker(drive))
                if out["dfi_sched_accept"]:
                    break
            for _ in range(self.rng.randrange(3, 9)):
                await self.step(self._tracker({}))
        while self.window is not None:
            await self.step(self._tracker({}))
        await self.idle(self.wl + 10)

    def finish(self):
        beats = self.beats
        bursts = [sum(b << (128 * i) for i, b in enumerate(beats[k:k + 4]))
                  for k in range(0, len(beats), 4)]
        if bursts != self.accepted_wr:
            wrong = [k for k, (a, b) in enumerate(zip(bursts, self.accepted_wr)) if a != b][:3]
            self.error(f"{len(bursts)} bursts, {len(self.accepted_wr)} WRs, first wrong {wrong}")
        self.dut._log.info(f"counts: {dict(self.counts)}")
        assert not self.errors, "\n".join(self.errors)


@cocotb.test()
async def dfi_update_window(dut):
    # Windows open at random beside WRs to both ranks at WL 2 to 12. No WR to
    # the rank is taken from the request to the done pulse, done comes in the
    # cycle after the rank's last beat has left the PHY (or the cycle after
    # the request), the write delay changes with it and nowhere else, and WRs
    # are taken again from the next cycle.
    bench = WindowBench(dut, random.Random(36))
    bench.window_chance = 0.06
    await bench.start()
    for phase in range(24):
        if phase % 4 == 0:
            bench.wl = bench.rng.randrange(2, 13)
            await bench.load()
        data = await bench.admit(bench.rng.randrange(4, 16))
        await bench.writes(data)
    bench.finish()
    assert bench.counts["windows"] > 60, dict(bench.counts)
    assert bench.counts["resumed at once"] > 10, dict(bench.counts)
    assert len(bench.windows) == bench.counts["windows"]


@cocotb.test()
async def dfi_update_window_longest(dut):
    # A window requested in the cycle after a WR to its rank was accepted must
    # wait for that burst to leave the PHY, so it holds the rank for WL + 6
    # cycles, the longest that a window may hold. Both ranks at WL 2 to 40.
    bench = WindowBench(dut, random.Random(39))
    bench.window_chance = 0.0
    await bench.start()
    lengths = []
    for wl in (2, 3, 8, 12, 40):
        bench.wl = wl
        await bench.load()
        data = await bench.admit(4)
        for entry, line in enumerate(data):
            rank = entry % 2
            while True:
                drive = dict(sched_cmd_valid=1, sched_cmd=CMD_WR, sched_cmd_kind=KIND_WRITE,
                             sched_cmd_entry=entry, sched_cmd_rank=rank,
                             sched_cmd_bank=bench.rng.getrandbits(3),
                             sched_cmd_col=bench.rng.getrandbits(5), entry_data=line)
                out = await bench.step(drive)
                if out["dfi_sched_accept"]:
                    break
            request = bench.cycle + 1
            bench.window = dict(rank=rank, delay=bench.rng.getrandbits(12), req=request)
            bench.counts["windows"] += 1
            held = 0
            while bench.window is not None:
                out = await bench.step(bench._tracker({}))
                held += (out["dfi_wr_hold"] >> rank) & 1
            lengths.append((wl, rank, bench.windows[-1]["done"] - request + 1, held))
            await bench.idle(3)
    bench.finish()
    dut._log.info(f"windows (WL, rank, cycles to done, held cycles) {lengths}")
    wrong = [item for item in lengths if not item[2] == item[3] == item[0] + 6]
    assert not wrong, f"windows not held for WL + 6 cycles: {wrong}"


@cocotb.test()
async def dfi_measured_hold(dut):
    # After a load with tracking on, WRs to each rank wait for its measured
    # bit, while other commands go on. Without tracking nothing waits.
    bench = WindowBench(dut, random.Random(37))
    bench.window_chance = 0.0
    await bench.start()
    held = 0
    for phase in range(16):
        bench.drift_en = phase % 4 != 3
        bench.wl = bench.rng.randrange(2, 9)
        await bench.load()
        data = await bench.admit(8)
        rank = bench.rng.getrandbits(1)
        bench.measured[rank] = 1
        await bench.writes(data, measure_at=(bench.cycle + bench.rng.randrange(20, 80), 1 - rank))
        held += bench.drift_en
    bench.finish()
    assert bench.counts["other during hold"] > 30, dict(bench.counts)
    assert held >= 10


@cocotb.test()
async def dfi_limit_hold(dut):
    # A drift limit of this channel or of the other one holds every WR of the
    # channel from its pulse. STALE rises two cycles later, and the hold ends
    # at the next load or when software clears STALE. ACT and PRE go on.
    bench = WindowBench(dut, random.Random(38))
    bench.window_chance = 0.0
    plan = {"rise": None, "clear": None}

    def stale_plan(bench, drive):
        cycle = bench.cycle
        if plan["rise"] == cycle:
            bench.stale = 1
            plan["rise"] = None
        if plan["clear"] == cycle:
            bench.stale = 0
            plan["clear"] = None
        if not bench.stale_hold and plan["rise"] is None and bench.rng.random() < 0.02:
            drive[bench.rng.choice(("drift_limit", "chan_peer_limit"))] = 1
            plan["rise"] = cycle + 2
            plan["clear"] = cycle + bench.rng.randrange(4, 60)

    bench.stale_plan = stale_plan
    await bench.start()
    for phase in range(20):
        bench.wl = bench.rng.randrange(2, 9)
        bench.stale = 0
        plan["rise"] = plan["clear"] = None
        await bench.load()
        data = await bench.admit(8)
        await bench.writes(data)
        if phase % 2:
            # A limit that only the next load ends
            await bench.step({"drift_limit": 1})
            plan["rise"] = bench.cycle + 2
            await bench.idle(bench.rng.randrange(3, 20))
    bench.finish()
    counts = bench.counts
    assert counts["wr held by limit"] > 50, dict(counts)
    assert counts["limit hold ended by clear"] > 5 and counts["limit hold ended by load"] > 3, \
        dict(counts)


@cocotb.test()
async def dfi_drift_en_release(dut):
    # Clearing DRIFT_EN releases the WR hold of a load in the first cycle in
    # which cfg_drift_en reads 0, with no rank measured. A load with DRIFT_EN
    # clear holds nothing, also once DRIFT_EN is set after it. The value in
    # the load cycle itself decides.
    bench = WindowBench(dut, random.Random(40))
    bench.window_chance = 0.0
    await bench.start()
    clears = 0
    for phase in range(16):
        kind = phase % 4
        bench.wl = bench.rng.randrange(2, 9)
        if kind in (0, 1):
            # Hold raised at the load, then released by the clear
            if kind == 1:
                bench.drift_en = 0
            await bench.load(drift_en=1)
            data = await bench.admit(8)
            rank = bench.rng.getrandbits(1)
            if bench.rng.random() < 0.5:
                bench.measured[1 - rank] = 1
            drive = dict(sched_cmd_valid=1, sched_cmd=CMD_WR, sched_cmd_kind=KIND_WRITE,
                         sched_cmd_entry=0, sched_cmd_rank=rank,
                         sched_cmd_bank=bench.rng.getrandbits(3),
                         sched_cmd_col=bench.rng.getrandbits(5), entry_data=data[0])
            for _ in range(bench.rng.randrange(2, 40)):
                out = await bench.step(dict(drive))
                bench.counts["held before the clear"] += not out["dfi_sched_accept"]
            bench.drift_en = 0
            clears += 1
            out = await bench.step(dict(drive))
            bench.counts["taken in the cycle of the clear"] += out["dfi_sched_accept"]
            if not out["dfi_sched_accept"]:
                # The bench check has recorded the refusal, this WR is retried
                await bench.writes(data)
            else:
                await bench.idle(4)
                await bench.writes(data, first=1)
        else:
            # No hold when the load saw DRIFT_EN clear
            bench.drift_en = 1 if kind == 3 else bench.rng.getrandbits(1)
            await bench.load(drift_en=0)
            data = await bench.admit(8)
            bench.drift_en = 1
            before = bench.counts["wr"]
            await bench.writes(data)
            bench.counts["taken with DRIFT_EN set after the load"] += bench.counts["wr"] - before
    bench.finish()
    counts = bench.counts
    assert counts["taken in the cycle of the clear"] == clears, dict(counts)
    assert counts["held before the clear"] >= 2 * clears, dict(counts)
    assert counts["taken with DRIFT_EN set after the load"] == 8 * 8, dict(counts)
