#!/usr/bin/env python3
# =============================================================================
# run_mutants.py : deliberate test bugs against the scheduler testbench
# =============================================================================
"""Each mutant is a deliberate test bug applied to a copy of the tree under the
build folder, never to the product. A mutant is killed when the unit suite
fails on it through an assertion, a testbench check or the cycle watchdog; a
build error does not count as a kill."""

import argparse
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]

MUTANTS = [
    ("stage_a_clear", "rtl/pdm_sched_adm.v",
     "assign adm_b_vector      = adm_b_match_q & ~adm_b_clear_q & ~adm_clear;",
     "assign adm_b_vector      = adm_b_match_q & ~adm_clear;",
     "clear of the compare cycle not applied to a new blocker vector"),
    ("stage_b_clear", "rtl/pdm_sched_adm.v",
     "assign adm_b_vector      = adm_b_match_q & ~adm_b_clear_q & ~adm_clear;",
     "assign adm_b_vector      = adm_b_match_q & ~adm_b_clear_q;",
     "clear of the store cycle not applied to a new blocker vector"),
    ("compare_issued", "rtl/pdm_sched_adm.v",
     "adm_match_a[e] = (adm_open[e] &&",
     "adm_match_a[e] = (adm_valid[e] &&",
     "hazard compare includes entries whose final command issued"),
    ("write_and_write", "rtl/pdm_sched_adm.v",
     "(adm_req_write || adm_write[e])) ||",
     "(adm_req_write && adm_write[e])) ||",
     "read-after-write and write-after-read hazards not recorded"),
    ("loop_depth", "rtl/pdm_timing.v",
     "localparam [TIM_CNT_W-1:0] TIM_LOOP = 4;",
     "localparam [TIM_CNT_W-1:0] TIM_LOOP = 5;",
     "timers loaded one cycle short"),
    ("no_derate_rcd", "rtl/pdm_timing.v",
     "assign tim_ld_rcd  = ref_derate ? tim_ld_rcd_der_q : tim_ld_rcd_q;",
     "assign tim_ld_rcd  = tim_ld_rcd_q;",
     "derating not added to tRCD"),
    ("copy_bypass", "rtl/pdm_timing.v",
     "tim_ld_rc_q <= f_loop_less(f_widen(tim_trc_q));",
     "tim_ld_rc_q <= f_loop_less(f_widen(cfg_trc));",
     "tRC taken from the register input instead of the copy"),
    ("copy_bypass_rcd", "rtl/pdm_timing.v",
     "tim_ld_rcd_q <= f_loop_less(f_widen(tim_trcd_q));",
     "tim_ld_rcd_q <= f_loop_less(f_widen(cfg_trcd));",
     "tRCD taken from the register input instead of the copy"),
    ("prea_keeps_open", "rtl/pdm_timing.v",
     ".bank_close       ((tim_acc_pre && bank_hit) || (tim_acc_prea && bank_rank_hit)),",
     ".bank_close       (tim_acc_pre && bank_hit),",
     "PREA does not close the banks of its rank"),
    ("faw_pointer", "rtl/pdm_timing.v",
     "rank_faw_ptr_q <= rank_faw_ptr_q + 2'd1;",
     "rank_faw_ptr_q <= rank_faw_ptr_q;",
     "four-activate window tracks one ACT only"),
    ("late_bus_mask", "rtl/pdm_sched_pick.v",
     "assign pick_col_s2[g] = pick_col_q[g] && late_free && !pick_kill_bus_now;",
     "assign pick_col_s2[g] = pick_col_q[g] && late_free;",
     "stage 2 ignores a data-bus command accepted in its cycle"),
    ("early_bank_mask", "rtl/pdm_sched_pick.v",
     "assign pick_kill_bank_s1 = pick_kill_bank_now | pick_kill_bank_q;",
     "assign pick_kill_bank_s1 = pick_kill_bank_now;",
     "stage 1 ignores bank commands accepted one cycle earlier"),
    ("rank_act_mask", "rtl/pdm_sched_pick.v",
     "assign pick_kill_act_s1  = pick_kill_act_now | pick_kill_act_q;",
     "assign pick_kill_act_s1  = 2'b00;",
     "stage 1 ignores ACT and REFPB of the rank"),
    ("no_beat_wait", "rtl/pdm_sched.v",
     "ent_data_ok_d = !f_has_beats(arb_req_kind);",
     "ent_data_ok_d = 1'b1;",
     "WR issued before the write beats arrived"),
    ("no_head_pre", "rtl/pdm_sched_pick.v",
     "(!pick_bank_used_s1[cand_id] || pick_head[g])",
     "!pick_bank_used_s1[cand_id]",
     "urgent entry cannot close a row that others hit"),
    ("no_head_dir", "rtl/pdm_sched_pick.v",
     "assign pick_dir_d = (|pick_urgent_ok) ? pick_head_write_s1 :",
     "assign pick_dir_d = 1'b0 ? pick_head_write_s1 :",
     "urgent entry does not turn the bus direction"),
    ("credit_in_flight", "rtl/pdm_sched_adm.v",
     "assign adm_used_ahead = adm_host_used_d +\n      {{INDEX_W{1'b0}}, adm_ready_rd || adm_ready_wr || adm_ready_rmw};",
     "assign adm_used_ahead = adm_host_used_d;",
     "credit ignores the line still in flight"),
    ("act_refresh_gate", "rtl/pdm_sched.v",
     "assign sched_cmd_valid = sched_cmd_valid_q && fsw_traffic_en && !sched_cmd_act_blocked &&",
     "assign sched_cmd_valid = sched_cmd_valid_q && fsw_traffic_en &&",
     "ACT picked before refresh claimed the bank still issues"),
    ("fill_freed_at_rd", "rtl/pdm_sched.v",
     "assign sched_free[g] = (ent_rd && !sched_write_q[g] && !sched_fill_q[g]) ||",
     "assign sched_free[g] = (ent_rd && !sched_write_q[g]) ||",
     "fill entry freed at its RD instead of its done"),
    ("fill_cleared_at_rd", "rtl/pdm_sched.v",
     "assign sched_clear[g] = ent_wr || (ent_rd && !sched_write_q[g] && !sched_fill_q[g]) ||",
     "assign sched_clear[g] = ent_wr || (ent_rd && !sched_write_q[g]) ||",
     "fill releases its waiting lines at its RD"),
    ("age_line_oldest", "rtl/pdm_sched.v",
     ".age_alloc      ({arb_req_valid, sched_adm_fill, sched_adm_wb}),\n"
     "      .age_alloc_index({sched_adm_index, sched_fill_index, sched_wb_index}),",
     ".age_alloc      ({sched_adm_wb, sched_adm_fill, arb_req_valid}),\n"
     "      .age_alloc_index({sched_wb_index, sched_fill_index, sched_adm_index}),",
     "line older than the fill and write-back admitted with it"),
    ("no_wait_blocker", "rtl/pdm_sched_adm.v",
     "(adm_wait_valid && (adm_wait_entry == e[INDEX_W-1:0]));",
     "1'b0;",
     "line does not wait on the pending fill it names"),
    ("no_fill_wb_compare", "rtl/pdm_sched_adm.v",
     "adm_fill_match_a[c] = (adm_open[c] && adm_write[c] &&",
     "adm_fill_match_a[c] = (1'b0 &&",
     "fill not ordered after an older write-back of its ECC line"),
    ("no_copy_wait", "rtl/pdm_sched.v",
     "ent_copied_d  = 1'b0;",
     "ent_copied_d  = 1'b1;",
     "write-back issues before its copy is done"),
    ("no_col_hold", "rtl/pdm_sched.v",
     "((sched_cmd == PDM_CMD_RD) && sched_cmd_ecc && ecc_col_hold) ||",
     "((sched_cmd == PDM_CMD_RD) && sched_cmd_ecc && 1'b0) ||",
     "RD of an ECC line issues during a cache copy"),
    ("no_copy_line_hold", "rtl/pdm_sched.v",
     "((sched_cmd == PDM_CMD_WR) && sched_cmd_ecc && ecc_copy_lines[sched_cmd_eline]);",
     "((sched_cmd == PDM_CMD_WR) && sched_cmd_ecc && 1'b0);",
     "WR of an ECC line issues while its cache line is being copied"),
    ("pool_ignored", "rtl/pdm_sched_adm.v",
     "assign adm_ecc_rd_ok = !adm_ecc_on || adm_pool_rd_ok;",
     "assign adm_ecc_rd_ok = 1'b1;",
     "read credit ignores the channel pool and merge lines"),
    ("write_reserve_no_arrival", "rtl/pdm_sched_adm.v",
     "assign adm_chan_one_limit = ADM_CHAN - ADM_ENTRY_ONE - adm_entry_ahead;",
     "assign adm_chan_one_limit = ADM_CHAN - ADM_ENTRY_ONE;",
     "write credit leaves out the line that may still arrive"),
    ("room_ignored", "rtl/pdm_sched_adm.v",
     "assign adm_room_ok = !adm_ecc_on || adm_ecc_room;",
     "assign adm_room_ok = 1'b1;",
     "credits ignore ecc_room"),
    ("wb_merge_lowest", "rtl/pdm_sched_adm.v",
     "adm_wb_line_d = {LINE_W{1'b0}};\n    for (k = 0; k < LINES; k = k + 1) begin",
     "adm_wb_line_d = {LINE_W{1'b0}};\n    for (k = LINES - 1; k >= 0; k = k - 1) begin",
     "write-back offered the RMW's merge line"),
    ("wb_entry_lowest", "rtl/pdm_sched_adm.v",
     "for (n = CHAN_FIRST; n < ENTRIES; n = n + 1) begin",
     "for (n = ENTRIES - 1; n >= CHAN_FIRST; n = n - 1) begin",
     "write-back offered the fill's entry"),
    ("load_keeps_counts", "rtl/pdm_timing_cnt.v",
     "assign cnt_base = cnt_clear ? {WIDTH{1'b0}} : cnt_dec;",
     "assign cnt_base = cnt_dec;",
     "a register load leaves the old spacing counts running"),
    ("load_ready_stale", "rtl/pdm_timing.v",
     "end else if (fsw_tim_load) begin\n      tim_act_ready   <= ~tim_bank_open;",
     "end else if (1'b0) begin\n      tim_act_ready   <= ~tim_bank_open;",
     "ready vectors of the cycle after a load come from the old counts"),
    ("ref_busy_late", "rtl/pdm_timing.v",
     "!(&tim_rfcab_zero) ||\n                                        tim_acc_refpb || tim_acc_refab);",
     "!(&tim_rfcab_zero));",
     "refresh busy misses the cycle after a REFPB or REFAB"),
    ("wait_runs_stopped", "rtl/pdm_sched.v",
     "end else if (fsw_traffic_en && !sched_urgent[g] && sched_valid_q[g]) begin",
     "end else if (!sched_urgent[g] && sched_valid_q[g]) begin",
     "starvation timers count while traffic is stopped"),
    ("stop_late", "rtl/pdm_sched.v",
     "assign sched_cmd_valid = sched_cmd_valid_q && fsw_traffic_en && !sched_cmd_act_blocked &&",
     "assign sched_cmd_valid = sched_cmd_valid_q && !sched_cmd_act_blocked &&",
     "a pick made before traffic stopped is still presented"),
]


def run_one(mutant, jobs_root, tests):
    name, path, old, new, _ = mutant
    work = jobs_root / name
    if work.exists():
        shutil.rmtree(work)
    for part in ("rtl", "dv/checkers", "dv/unit/sched"):
        shutil.copytree(ROOT / part, work / part)
    target = work / path
    text = target.read_text()
    if text.count(old) != 1:
        return name, "not applied", ""
    target.write_text(text.replace(old, new))
    env = dict(os.environ, PDM_SCHED_ROOT=str(work), PDM_SCHED_BUILD=str(work / "build"),
               PDM_SCHED_REBUILD="1")
    cmd = [sys.executable, "-m", "pytest", "-x", "-q", str(HERE / "test_sched.py")]
    if tests:
        cmd += ["-k", tests]
    proc = subprocess.run(cmd, cwd=work, env=env, capture_output=True, text=True, timeout=3600)
    out = proc.stdout + proc.stderr
    (work / "pytest.log").write_text(out)
    if "ERROR at setup" in out or "ERROR collecting" in out:
        return name, "build error", ""
    if proc.returncode == 0:
        return name, "survived", ""
    return name, "killed", first_failure(out)


def first_failure(out):
    """Names the failing test and the first assertion or testbench check."""
    failed = [line.split("[")[1].split("]")[0] for line in out.splitlines()
              if line.startswith("FAILED") and "[" in line]
    cause = ""
    for line in out.splitlines():
        match = re.search(r"Assertion failed in \S*\.(\w+):", line)
        if match:
            cause = match.group(1)
            break
        if "ERROR    cocotb" in line and "cycle" in line:
            cause = "testbench: " + line.split("cycle", 1)[1].split(":", 1)[1].strip()[:60]
            break
        if "watchdog" in line:
            cause = "cycle watchdog"
            break
    return ", ".join(failed) + (f" ({cause})" if cause else "")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--only", default="")
    parser.add_argument("--tests", default="")
    parser.add_argument("--out", default="build/sched/mutants")
    parser.add_argument("--table", action="store_true", help="summarize existing logs only")
    args = parser.parse_args()
    jobs_root = Path(args.out).resolve()
    jobs_root.mkdir(parents=True, exist_ok=True)
    chosen = [m for m in MUTANTS if not args.only or m[0] in args.only.split(",")]
    if args.table:
        results = []
        for mutant in chosen:
            log = jobs_root / mutant[0] / "pytest.log"
            if not log.exists():
                results.append((mutant[0], "not run", ""))
                continue
            out = log.read_text()
            if "ERROR at setup" in out or "ERROR collecting" in out:
                results.append((mutant[0], "build error", ""))
            elif " passed" in out and "failed" not in out:
                results.append((mutant[0], "survived", ""))
            else:
                results.append((mutant[0], "killed", first_failure(out)))
    else:
        with ThreadPoolExecutor(max_workers=args.jobs) as pool:
            results = list(pool.map(lambda m: run_one(m, jobs_root, args.tests), chosen))
    print("| Deliberate test bug | Effect | Result | First failing test |")
    print("|---|---|---|---|")
    for (name, _, _, _, effect), (_, result, failed) in zip(chosen, results):
        print(f"| {name} | {effect} | {result} | {failed} |")
    return 0 if all(r[1] == "killed" for r in results) else 1


if __name__ == "__main__":
    sys.exit(main())
