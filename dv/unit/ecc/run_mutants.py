#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : deliberate test bugs against the ECC unit benches
# =============================================================================
"""The deliberate test bugs of this bench, run by the shared runner in
dv/mutants.py on copies of the tree."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

import mutants  # noqa: E402

MUTANTS = [
    ("victim_pinned", "rtl/pdm_ecc_tags.v",
     "candidate_d[k] = !pinned_d[k] && !data_queue_lines[k];",
     "candidate_d[k] = !data_queue_lines[k];",
     "pinned lines offered as victims"),
    ("victim_queued", "rtl/pdm_ecc_tags.v",
     "candidate_d[k] = !pinned_d[k] && !data_queue_lines[k];",
     "candidate_d[k] = !pinned_d[k];",
     "lines with a queued sector write offered as victims"),
    ("dirty_first", "rtl/pdm_ecc_tags.v",
     "    if (ecc_flush_req) begin\n      prefer_d = dirty_cand_d;",
     "    if (1'b1) begin\n      prefer_d = candidate_d;",
     "victim choice ignores the clean preference"),
    ("fill_overwrites", "rtl/pdm_ecc_tags.v",
     "assign tags_fill_write = ~{fill_line_sectors[{dfi_fill_beat, 1'b1}],",
     "assign tags_fill_write = ~{1'b0 & fill_line_sectors[{dfi_fill_beat, 1'b1}],",
     "fill beat overwrites a valid odd sector"),
    ("evict_keeps_valid", "rtl/pdm_ecc_tags.v",
     "<= evict ? {SECTORS{1'b0}} : valid_kept;\n          dirty_q[SECTORS*g+:SECTORS] <= evict ? "
     "{SECTORS{1'b0}} : dirty_kept;",
     "<= valid_kept;\n          dirty_q[SECTORS*g+:SECTORS] <= dirty_kept;",
     "eviction keeps the old sector bits"),
    ("pending_kept", "rtl/pdm_ecc_tags.v",
     "pending_q[g] <= 1'b0;",
     "pending_q[g] <= pending_q[g];",
     "pending fill never cleared"),
    ("rd_no_unpin", "rtl/pdm_ecc_tags.v",
     "assign pin_down_rd = dfi_ecc_rd_valid && dfi_ecc_rd_unpin && (dfi_ecc_rd_line == g);",
     "assign pin_down_rd = 1'b0;",
     "RD of a read never releases its pin"),
    ("room_one_line", "rtl/pdm_ecc_tags.v",
     "ecc_room    <= two_free_d && !data_copy_pending;",
     "ecc_room    <= (|candidate_d) && !data_copy_pending;",
     "room with a single free line"),
    ("room_copy", "rtl/pdm_ecc_tags.v",
     "ecc_room    <= two_free_d && !data_copy_pending;",
     "ecc_room    <= two_free_d;",
     "room ignores queued copies"),
    ("wb_full_always", "rtl/pdm_ecc_tags.v",
     "assign ecc_adm_wb_full = &victim_sectors_q;",
     "assign ecc_adm_wb_full = |victim_sectors_q;",
     "partial write-back marked full"),
    ("recent_never_swept", "rtl/pdm_ecc_tags.v",
     "assign sweep_d = ~|fresh_d;",
     "assign sweep_d = 1'b0;",
     "recent bits are never cleared"),
    ("flush_no_ready", "rtl/pdm_ecc_tags.v",
     "!arb_req_valid && ready_ecc_q &&",
     "!arb_req_valid &&",
     "flush write-back ignores the scheduler ready"),
    ("rows14_slice", "rtl/pdm_ecc_tags.v",
     "PDM_ROWS_14: ecc_row = {2'b00, PDM_ECC_ROW_TOP, row_high[10:0]};",
     "PDM_ROWS_14: ecc_row = {2'b00, PDM_ECC_ROW_TOP, row_high[11:1]};",
     "ECC row of 14-bit rows shifted by one"),
    ("write_ignores_fill", "rtl/pdm_ecc_data.v",
     "assign write_direct = dfi_ecc_wr_valid && !fill_write[write_bank] && !queue_bank_busy[write_bank];",
     "assign write_direct = dfi_ecc_wr_valid && !queue_bank_busy[write_bank];",
     "sector write meeting a fill beat is dropped"),
    ("no_forward", "rtl/pdm_ecc_data.v",
     "rd_forward_s1 <= forward_hit;",
     "rd_forward_s1 <= 1'b0;",
     "capture read misses queued sector writes"),
    ("forward_oldest", "rtl/pdm_ecc_data.v",
     "      if (queue_match[q]) begin\n        forward_hit  = 1'b1;",
     "      if (queue_match[q] && !forward_hit) begin\n        forward_hit  = 1'b1;",
     "capture read takes the oldest matching queued write"),
    ("wr_hold_late", "rtl/pdm_ecc_data.v",
     "wr_hold_q      <= queue_valid_d[QUEUE-2];",
     "wr_hold_q      <= queue_valid_d[QUEUE-1];",
     "WR hold raised only when the queue is full"),
    ("no_bypass", "rtl/pdm_ecc_data.v",
     "assign bank_bypass[b] = bank_rd_want[b] && bank_wr_en[b] &&",
     "assign bank_bypass[b] = 1'b0 && bank_wr_en[b] &&",
     "read of the word being written goes to the RAM"),
    ("hold_short", "rtl/pdm_ecc_data.v",
     "assign ecc_col_hold = act_valid_q;",
     "assign ecc_col_hold = act_valid_q && (act_beat_q != 2'd3);",
     "hold drops in the last copy cycle"),
    ("copy_lines_no_wait", "rtl/pdm_ecc_data.v",
     "({LINES{wait_valid_d}} & ({{(LINES - 1) {1'b0}}, 1'b1} << wait_line_d));",
     "({LINES{1'b0}} & ({{(LINES - 1) {1'b0}}, 1'b1} << wait_line_d));",
     "copy lines leave out the waiting copy"),
    ("copy_bits_beat0", "rtl/pdm_ecc_data.v",
     "ecc_copy_sector_valid <= act_sectors_q[{act_beat_q, 1'b0}+:2];",
     "ecc_copy_sector_valid <= act_sectors_q[0+:2];",
     "copy sector bits taken from beat 0"),
    ("mode_one_idle", "rtl/pdm_ecc_mode.v",
     "assign mode_idle_two = mode_idle_now && mode_idle_q;",
     "assign mode_idle_two = mode_idle_now;",
     "mode change after a single idle cycle"),
    ("mode_one_flush", "rtl/pdm_ecc_mode.v",
     "if (&ecc_flush_done) begin",
     "if (|ecc_flush_done) begin",
     "ECC off after the first channel's flush"),
    ("scrub_no_fill", "rtl/pdm_ecc_tags.v",
     "(arb_req_kind == PDM_KIND_RMW) || (arb_req_kind == PDM_KIND_SCRUB);\n  assign req_needs",
     "(arb_req_kind == PDM_KIND_RMW);\n  assign req_needs",
     "scrub not looked up"),
    ("scrub_fill_skipped", "rtl/pdm_ecc_tags.v",
     "(arb_req_kind == PDM_KIND_RMW) || (arb_req_kind == PDM_KIND_SCRUB);\n\n",
     "(arb_req_kind == PDM_KIND_RMW);\n\n",
     "scrub of an invalid sector admitted without a fill"),
    ("scrub_unpin_ignored", "rtl/pdm_ecc_tags.v",
     "assign pin_down_scrub = dfi_ecc_unpin_valid && (dfi_ecc_unpin_line == g);",
     "assign pin_down_scrub = 1'b0;",
     "unpin of a scrub without a WR ignored"),
]


def run_one(mutant, work, tests):
    cmd = [sys.executable, "-m", "pytest", "-x", "-q", str(work / "dv/unit/ecc/test_ecc.py")]
    if tests:
        cmd += ["-k", tests]
    return mutants.run_mutant(mutant, work, ("rtl", "dv/checkers", "dv/unit/ecc"), cmd,
                              dict(PDM_ECC_ROOT=str(work), PDM_ECC_BUILD_DIR=str(work / "build")))


if __name__ == "__main__":
    sys.exit(mutants.main(MUTANTS, run_one, "build/ecc/mutants", jobs=2))
