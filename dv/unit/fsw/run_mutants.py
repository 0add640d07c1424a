#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : deliberate test bugs against the sequencer testbench
# =============================================================================
"""The deliberate test bugs of this bench, run by the shared runner in
dv/mutants.py on copies of the tree. A bug is caught only by a case that is
not pinned as a known failure, or by a pinned case that fails in another
way than its pin. A pinned case that passes on a bug catches nothing."""

import argparse
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
for folder in (HERE, HERE.parents[1]):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

import mutants  # noqa: E402
import test_fsw  # noqa: E402

MUTANTS = [
    ("short_guard", "rtl/pdm_fsw_seq.v",
     "localparam [GUARD_W-1:0] GUARD_CYCLES = 2'd3;",
     "localparam [GUARD_W-1:0] GUARD_CYCLES = 2'd1;",
     "stale ready, closed and drained bits trusted after the sequencer's own change"),
    ("short_settle", "rtl/pdm_fsw_seq.v",
     "localparam [WAIT_W-1:0] SETTLE_CYCLES = 2'd3;",
     "localparam [WAIT_W-1:0] SETTLE_CYCLES = 2'd1;",
     "register views used one cycle after a set-point change"),
    ("old_period_only", "rtl/pdm_fsw_time.v",
     "wire [PDM_NS_W-1:0] time_base = fsw_period_window ? time_min_q : time_cur_q;",
     "wire [PDM_NS_W-1:0] time_base = time_cur_q;",
     "tFC and time base count the old period between acknowledge and ready"),
    ("ack_cycle_old_period", "rtl/pdm_fsw_time.v",
     "wire [TFC_W-1:0] time_tfc_next = fsw_period_ack_now ? time_tfc_min : time_tfc_base;",
     "wire [TFC_W-1:0] time_tfc_next = time_tfc_base;",
     "tFC counts the acknowledge cycle at the old period"),
    ("window_drops_early", "rtl/pdm_fsw.v",
     ".fsw_period_window  (fsw_freq_window || fsw_period_known_q),",
     ".fsw_period_window  (fsw_freq_window),",
     "cycle after the ready counted at the current period before it is updated"),
    ("half_tfc", "rtl/pdm_fsw_seq.v",
     "fsw_tfc_q   <= {1'b0, cfg_tgt_tfc} - 1'b1;\n"
     "            fsw_state_q <= FSW_SW_SLOT;",
     "fsw_tfc_q   <= {2'b0, cfg_tgt_tfc[15:1]};\n"
     "            fsw_state_q <= FSW_SW_SLOT;",
     "tFC timer loaded with half the target's TFC"),
    ("untagged_ready", "rtl/pdm_fsw_seq.v",
     "wire fsw_tagged = phy_freq_ready && (phy_freq_ready_sp == fsw_req_sp_q) && fsw_ack_seen_q;",
     "wire fsw_tagged = phy_freq_ready && fsw_ack_seen_q;",
     "a ready counts whatever its tag"),
    ("no_ack_low_wait", "rtl/pdm_fsw_seq.v",
     "if (!fsw_out_expired && fsw_ack_low_q && fsw_wait_done) begin",
     "if (!fsw_out_expired && fsw_wait_done) begin",
     "recovery request raised before the acknowledge is seen low"),
    ("skip_on_old_clock", "rtl/pdm_fsw_seq.v",
     "fsw_skip_q <= !fsw_return_q && (fsw_rec_sp_q == fsw_old_sp_q) && phy_freq_ready &&",
     "fsw_skip_q <= !fsw_return_q && phy_freq_ready &&",
     "recovery clock skipped whenever the PHY still runs the old set point"),
    ("writeback_no_tfc", "rtl/pdm_fsw_step.v",
     "FSW_RC_WRITE: begin\n        if (fsw_tfc_done) begin",
     "FSW_RC_WRITE: begin\n        if (1'b1) begin",
     "FSP-OP write-back without waiting for tFC"),
    ("no_return_leg", "rtl/pdm_fsw_seq.v",
     "if (fsw_rec_sp_q != fsw_old_sp_q) begin",
     "if (1'b0) begin",
     "old clock never requested after the write-back"),
    ("cause_always_timeout", "rtl/pdm_fsw_step.v",
     "&& fsw_wrong_tag) ?",
     "&& 1'b0) ?",
     "a ready with another tag not recorded in ABORT_CAUSE"),
    ("timeout_one_early", "rtl/pdm_fsw_time.v",
     "if (time_out_cnt_q == {PDM_FSW_TO_W{1'b0}}) begin",
     "if (time_out_cnt_q <= 8'd1) begin",
     "step times out at the k-th tick instead of the (k+1)-th"),
    ("operating_slot_written", "rtl/pdm_fsw_seq.v",
     "fsw_new_slot_q    <= !fsw_op_slot;",
     "fsw_new_slot_q    <= fsw_op_slot;",
     "switch writes the operating slot"),
    ("vref_halves_swapped", "rtl/pdm_fsw_slot.v",
     "fsw_seq_mrv <= {slot_mrv_ch1, slot_mrv_ch0};",
     "fsw_seq_mrv <= {slot_mrv_ch0, slot_mrv_ch1};",
     "channel values of the port MRW swapped"),
    ("quiet_ignores_spacing", "rtl/pdm_fsw_seq.v",
     "(fsw_all_idle || (fsw_quiet_next_q == QUIET_DRAIN))",
     "1'b1",
     "timing load at the end of a DQ training while a spacing rule still runs"),
    ("no_drain_wait", "rtl/pdm_fsw_step.v",
     "assign fsw_drain_ok   = fsw_drained || (&step_drained_q && fsw_answer_ok);",
     "assign fsw_drain_ok   = 1'b1;",
     "PREA without waiting for both channels to drain"),
    ("busy_not_refused", "rtl/pdm_fsw.v",
     "wire fsw_req_open = regs_fsw_req && fsw_idle && fsw_init_done",
     "wire fsw_req_open = regs_fsw_req && fsw_init_done",
     "a request during a switch is not refused"),
    ("unusable_accepted", "rtl/pdm_fsw.v",
     "cfg_fsw_usable[cfg_fsw_target];",
     "1'b1;",
     "USABLE ignored"),
    ("vref_on_failed_channel", "rtl/pdm_fsw_slot.v",
     "slot_taken_q  <= ~fsw_slot_vref_chan;\n"
     "          fsw_seq_valid <= fsw_slot_vref_chan;",
     "slot_taken_q  <= {CHANNELS{1'b0}};\n"
     "          fsw_seq_valid <= {CHANNELS{1'b1}};",
     "trained code written on a channel on which the rank failed"),
    ("vref_only_if_both_pass", "rtl/pdm_fsw.v",
     "(fsw_ct_rank_pass != 2'b00);",
     "(fsw_ct_rank_pass == 2'b11);",
     "no VREF_CA write for a rank that failed on one channel only"),
    ("fail_log_channel_0", "rtl/pdm_fsw_train.v",
     "fsw_cat_fail_chan  <= rank_fail_q;",
     "fsw_cat_fail_chan  <= {1'b0, rank_fail_q[0]};",
     "failure log names channel 0 only"),
    ("first_attempt_not_logged", "rtl/pdm_fsw_train.v",
     "wire log_first = busy_q && (attempt_fail_q != 2'b00);",
     "wire log_first = 1'b0;",
     "a failed first attempt gives no failure log entry"),
    ("first_attempt_as_retry", "rtl/pdm_fsw_train.v",
     "fsw_cat_fail_chan  <= attempt_fail_q;\n        fsw_cat_fail_rank  <= rank_q;\n"
     "        fsw_cat_fail_retry <= 1'b0;",
     "fsw_cat_fail_chan  <= attempt_fail_q;\n        fsw_cat_fail_rank  <= rank_q;\n"
     "        fsw_cat_fail_retry <= 1'b1;",
     "a failed first attempt logged with RETRY set"),
    ("done_margin_ignored", "rtl/pdm_fsw_train.v",
     "(|(rank_done_q & ~margin_ok_q))",
     "1'b0",
     "a channel whose rank is done is no longer checked against its margin"),
]


# -----------------------------------------------------------------------------
# Verdict from the outcome of every case
# -----------------------------------------------------------------------------
PINNED = {f"test_fsw_dq_rules[{name}]" for name, known in test_fsw.DQ_RULE_TESTS if known}

case_outcomes = mutants.case_outcomes


def judge(cases):
    """killed, survived or build error, and the cases that decide it."""
    return mutants.judge_cases(cases, PINNED)


def run_one(mutant, work, tests):
    junit = work / "cases.xml"
    cmd = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", "-rfEx",
           f"--junitxml={junit}", str(work / "dv" / "unit" / "fsw" / "test_fsw.py")]
    name, by_status, failed = mutants.run_mutant(
        mutant, work, ("rtl", "dv/checkers", "dv/unit/fsw"), cmd,
        dict(PDM_BUILD_DIR=str(work / "build")))
    if by_status in ("not applied", "build error"):
        return name, by_status, failed
    result, deciding = judge(case_outcomes(junit))

    # The exit status alone is kept beside the verdict for comparison
    (work / "verdict.txt").write_text(f"by cases: {result} {deciding}\n"
                                      f"by exit status: {by_status} {failed}\n")
    return name, result, deciding


def saved_table(argv):
    """The table of an earlier run, judged again from the case outcomes kept
    with each bug. The shared table option would judge by exit status."""
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", action="store_true")
    parser.add_argument("--only", default="")
    parser.add_argument("--out", default="build/fsw/mutants")
    args, _ = parser.parse_known_args(argv)
    chosen = [m for m in MUTANTS if not args.only or m[0] in args.only.split(",")]
    print("| Deliberate test bug | Effect | Result | Failing tests |")
    print("|---|---|---|---|")
    results = []
    for name, _, _, _, effect in chosen:
        junit = Path(args.out).resolve() / name / "cases.xml"
        result, deciding = judge(case_outcomes(junit)) if junit.is_file() else ("not run", "")
        results.append(result)
        print(f"| {name} | {effect} | {result} | {deciding} |")
    return 0 if all(result == "killed" for result in results) else 1


if __name__ == "__main__":
    if "--table" in sys.argv[1:]:
        sys.exit(saved_table(sys.argv[1:]))
    sys.exit(mutants.main(MUTANTS, run_one, "build/fsw/mutants", jobs=2))
