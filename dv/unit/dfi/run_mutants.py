#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : deliberate test bugs against the DFI unit testbench
# =============================================================================
"""The deliberate test bugs of this bench, run by the shared runner in
dv/mutants.py on copies of the tree."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[1]))

import mutants  # noqa: E402

MUTANTS = [
    ("no_poison", "rtl/pdm_dfi_check.v",
     "? PDM_ECC_POISON :",
     "? {PDM_CHECK_W{1'b0}} :",
     "uncovered uncorrectable word not poisoned"),
    ("check_bit_ue", "rtl/pdm_ecc_dec.v",
     "dec_check_hit[word_index] = 1'b1;",
     "dec_check_hit[word_index] = 1'b0;",
     "check-bit error classified uncorrectable"),
    ("wrong_column", "rtl/include/pdm_ecc.vh",
     "8'h8F, 8'hC7, 8'hE3, 8'hF1, 8'hF8, 8'h7C, 8'h3E, 8'h1F,",
     "8'h8F, 8'hC7, 8'hE3, 8'hF1, 8'hF8, 8'h7C, 8'h3E, 8'h2F,",
     "column of data bit 56 mistyped"),
    ("wb_valid_sectors", "rtl/pdm_dfi_rdret.v",
     "? ~merge_sv_bits[",
     "? merge_sv_bits[",
     "write-back RD overwrites the sectors valid at copy time"),
    ("fill_last_dropped", "rtl/pdm_dfi_rdret.v",
     "assign rd_fill        = phy_rd_valid && head_fill;",
     "assign rd_fill        = phy_rd_valid && head_fill && (rd_beat_q != BEAT_LAST);",
     "last fill beat of a line dropped"),
    ("copy_last_dropped", "rtl/pdm_dfi_merge.v",
     "if (ecc_copy_valid && ({ecc_copy_merge, ecc_copy_beat} == SLOT_INDEX)) begin\n"
     "            merge_data_q",
     "if (ecc_copy_valid && (ecc_copy_beat != 2'd3) &&"
     " ({ecc_copy_merge, ecc_copy_beat} == SLOT_INDEX)) begin\n"
     "            merge_data_q",
     "last copy beat of a write-back dropped"),
    ("stale_check_bytes", "rtl/pdm_dfi_check.v",
     "rmw_stored) ^ rmw_kept_check ^",
     "rmw_stored) ^",
     "check bytes of the kept old bytes not added"),
    ("early_merge_done", "rtl/pdm_dfi_rdret.v",
     "merge_done_q        <= merge_last;",
     "merge_done_q        <= merge_ret_valid && (merge_ret_beat == 2'd2);",
     "merge reported one beat early"),
    ("ref_mrv_dropped", "rtl/pdm_dfi.v",
     "      acc_mrv  = ref_cmd_mrv;\n",
     "",
     "MRW value of a refresh-port command not passed to the PHY"),
    ("ca_delay_ranks_crossed", "rtl/pdm_dfi.v",
     "ca_delay1_q <= cfg_ca_delay[PDM_TAP_W+:PDM_TAP_W];",
     "ca_delay1_q <= cfg_ca_delay[0+:PDM_TAP_W];",
     "rank 1 CA delay taken from the rank 0 field"),
    ("ca_delay_follows_input", "rtl/pdm_dfi.v",
     "end else if (fsw_tim_load) begin\n      ca_delay0_q <= cfg_ca_delay[0+:PDM_TAP_W];",
     "end else begin\n      ca_delay0_q <= cfg_ca_delay[0+:PDM_TAP_W];",
     "rank 0 CA delay follows the register input without a load"),
    ("busy_without_reads", "rtl/pdm_dfi.v",
     "assign dfi_data_busy = dfi_wdata_busy || dfi_rdret_busy;",
     "assign dfi_data_busy = dfi_wdata_busy;",
     "data in flight ignores reads and MRR responses"),
    ("scrub_stale_strobes", "rtl/pdm_dfi_check.v",
     "assign rmw_strb_s2 = rmw_scrub_s2 ? {PDM_STRB_W{1'b0}} : rmw_strb_ram_s2;",
     "assign rmw_strb_s2 = rmw_strb_ram_s2;",
     "scrub merges with the strobes of the entry's earlier line"),
    ("scrub_stale_checks", "rtl/pdm_dfi_check.v",
     "(rmw_scrub_s2 ? {BEAT_CHECK_W{1'b0}} : rmw_stored)",
     "rmw_stored",
     "scrub merges with the check bytes of the entry's earlier line"),
    ("scrub_flagged_rmw", "rtl/pdm_dfi_rdret.v",
     "assign report_rmw = dec_merge_s2 && !dec_scrub_s2;",
     "assign report_rmw = dec_merge_s2;",
     "reports of a scrub carry the RMW flag"),
    ("scrub_fixed_by_ue", "rtl/pdm_dfi_rdret.v",
     "assign line_ce_d  = (dec_merge_s2 && (dec_ce_s2 != {BEAT_WORDS{1'b0}})) ||",
     "assign line_ce_d  = (dec_merge_s2 && (dec_ue_s2 != {BEAT_WORDS{1'b0}})) ||",
     "merge flag set by uncorrectable words instead of corrected ones"),
    ("scrub_no_unpin", "rtl/pdm_dfi.v",
     "scrub_unpin_q       <= scrub_clean;",
     "scrub_unpin_q       <= 1'b0;",
     "scrub without a WR keeps its pin"),
    ("scrub_done_unfixed", "rtl/pdm_dfi.v",
     "scrub_done_fixed_q  <= scrub_wr_done;",
     "scrub_done_fixed_q  <= 1'b0;",
     "scrub done never reports its WR"),
    ("scrub_wr_from_ram", "rtl/pdm_dfi.v",
     ".dfi_wr_acc_wb    (dfi_cmd_wb || dfi_cmd_scrub),",
     ".dfi_wr_acc_wb    (dfi_cmd_wb),",
     "scrub WR takes bytes from the write data RAM"),
    ("poison_count_one", "rtl/pdm_dfi.v",
     "poison_count_q <= {1'b0, merge_rd_poison[0]} + {1'b0, merge_rd_poison[1]};",
     "poison_count_q <= {1'b0, merge_rd_poison[0]};",
     "poison count misses the upper word of a beat"),
]


def run_one(mutant, work, tests):
    cmd = [sys.executable, "-m", "pytest", "-q", str(work / "dv" / "unit" / "dfi" / "test_dfi.py")]
    return mutants.run_mutant(mutant, work, ("rtl", "dv/checkers", "dv/unit/dfi"), cmd,
                              dict(PDM_BUILD_DIR=str(work / "build")))


if __name__ == "__main__":
    sys.exit(mutants.main(MUTANTS, run_one, "build/dfi/mutants", jobs=2))
