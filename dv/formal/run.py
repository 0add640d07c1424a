#!/usr/bin/env python3
# =============================================================================
# run.py : run the SymbiYosys proofs and print their table
# =============================================================================

import argparse
import concurrent.futures
import os
import pathlib
import re
import signal
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]

# Proof, property, unit and size. Mode, depth and engine come from the .sby
# file, so the table cannot drift from what ran. A cover run passes only when
# every cover statement of its harness is reached.
SCHED_SIZE = "10 entries (2 host, 8 channel), free WR hold per rank"
STARVE_SIZE = ("4 entries (2 host, 2 channel), T_x 2, M F Q 2, T_ref U 4, "
               "SCHED_STARVE up to 3, free WR hold per rank")
TAGS_SIZE = "16 lines (64 in the design)"
TRACK_SIZE = "16 records (full depth)"
PORT_SIZE = "2 IDs, 32 ROB slots, 8 bursts (full size)"
LANE_SIZE = "2 ranks, WL up to 255 (full size)"
TIMING_SIZE = ("spacing registers up to 7, DERATE up to 3, commands to every bank, "
               "permits of bank 0 of each rank and MPC permits")
REFRESH_SIZE = ("TREFI 2 to 7, POSTPONE up to 15, two ranks, either refresh mode, "
                "no MR4, ZQ or pull-in")
HOLD_SIZE = ("TREFI 12 to 15, POSTPONE up to 15, one rank, rows in banks 0 and 1, either "
             "refresh mode, T_close 2, T_permit 2, no MR4, ZQ, pull-in or quiesce")
HOLD_PB_SIZE = ("TREFI 12, POSTPONE up to 11, one rank, rows in banks 0 and 1, per-bank "
                "mode, T_close 2, T_permit 2, no MR4, ZQ, pull-in or quiesce")
HOLD_AB_SIZE = ("TREFI 12, POSTPONE up to 11, one rank, rows in banks 0 and 1, all-bank "
                "mode, T_close 2, T_permit 2, no MR4, ZQ, pull-in or quiesce")
QUIESCE_SIZE = ("TREFI 12, POSTPONE 8, one rank, rows in banks 0 and 1, either refresh mode, "
                "T_close 2, T_permit 2, quiesces while the debt is below POSTPONE")
LEV_SIZE = ("TREFI 24, POSTPONE up to 15, two ranks, either refresh mode, T_permit 2, one DQ "
            "training, debt within POSTPONE up to 6 cycles after a leveling exit, no MR4, ZQ, "
            "pull-in or hold-off")
LEV_EDGE_SIZE = ("TREFI 8, POSTPONE up to 15, two ranks, either refresh mode, T_permit 2, one "
                 "DQ training, debt within POSTPONE up to 6 cycles after a leveling exit, no MR4, "
                 "ZQ, pull-in or hold-off")
LEV_REACH_SIZE = ("TREFI 8 to 24, POSTPONE up to 15, two ranks, either refresh mode, T_permit 2, "
                  "one DQ training, debt within POSTPONE up to 6 cycles after a leveling exit, no "
                  "MR4, ZQ, pull-in or hold-off")
MAINT_SIZE = ("MR4_INTERVAL and ZQ_INTERVAL up to 7, TREFI 2 to 7, two ranks, refresh on or "
              "off, no pull-in")
MAINT_LEV_SIZE = ("MR4_INTERVAL and ZQ_INTERVAL up to 7, TREFI 2 to 7, two ranks, refresh on or "
                  "off, traffic or DQ training with leveling, no pull-in")

# Proofs that fail today and are kept as known issues. Their failure does not
# fail the target, and a pass does, so that the list is kept up to date.
KNOWN = {
    "refresh_debt_quiesce": "debt one above POSTPONE after a quiesce that ends at POSTPONE",
}

# Seconds of each proof at the last measurement, used only to start the long
# ones first so that the pool ends close to the sum of times over the jobs
WEIGHT = {
    "port_reach": 245, "refresh": 200, "port_start_reach": 173, "port_data_reach": 161,
    "port_data_bmc": 150, "port_order": 133, "ecc_tags": 95, "sched_noloss": 86,
    "refresh_debt": 70, "sched_head_step": 69, "sched_reach": 65, "sched_starve_reach": 60,
    "timing_reach": 55, "refresh_debt_quiesce": 68, "refresh_hold_step": 38,
    "refresh_lev_debt": 66, "refresh_lev": 22, "refresh_lev_debt_edge": 86,
}

PROOFS = [
    ("sched_noloss", "scheduler entries neither lost nor duplicated, no WR to a held rank",
     "pdm_sched", SCHED_SIZE),
    ("sched_reach", "scheduler harness reaches reuse, every release and a WR withdrawn by its hold",
     "pdm_sched", SCHED_SIZE),
    ("sched_starve",
     "scheduler entries urgent within SCHED_STARVE in age order, blockers older",
     "pdm_sched", STARVE_SIZE),
    ("sched_starve_reach", "starvation harness reaches an urgent head and a long wait",
     "pdm_sched", STARVE_SIZE),
    ("sched_head",
     "scheduler head as described, keeps bank and direction, wins its pick, gives way, "
     "a held WR exempt from its candidate and the rank mask",
     "pdm_sched", STARVE_SIZE),
    ("sched_head_step",
     "scheduler head's command accepted within 12 counted cycles of its permit, "
     "count ended while its WR is held",
     "pdm_sched", STARVE_SIZE),
    ("sched_head_reach",
     "head harness reaches a row miss, refresh in its slot, a withdrawn head, every rule, "
     "a held WR turned to and accepted",
     "pdm_sched", STARVE_SIZE),
    ("timing", "timing permits rise within their longest rule, never before the shortest, "
     "fall only at a command", "pdm_timing", TIMING_SIZE),
    ("timing_reach", "timing harness reaches a rise at the longest and a derated rule, and falls",
     "pdm_timing", TIMING_SIZE),
    ("refresh", "forced refresh of a rank within its ticks plus POSTPONE - URGENT + 1, "
     "refresh yields to a waiting head", "pdm_refresh", REFRESH_SIZE),
    ("refresh_reach", "refresh harness reaches forced bursts, a yield and the unforced REFPB "
     "of a wait", "pdm_refresh", REFRESH_SIZE),
    ("refresh_level", "ACT hold from its flop equals the URGENT compare of the present debt "
     "while URGENT is unchanged", "pdm_refresh_rank", "one rank, every input free"),
    ("refresh_level_reach", "hold level harness reaches a hold and a hold that lags a URGENT "
     "change", "pdm_refresh_rank", "one rank, every input free"),
    ("refresh_debt", "refresh debt of a rank within POSTPONE while traffic runs",
     "pdm_refresh", HOLD_SIZE),
    ("refresh_debt_quiesce", "refresh debt of a rank within POSTPONE across quiesces that end "
     "at POSTPONE", "pdm_refresh", QUIESCE_SIZE),
    ("refresh_hold", "per-bank: engine share of an ACT hold step within 3 owed cycles",
     "pdm_refresh", HOLD_PB_SIZE),
    ("refresh_hold_step", "per-bank: forced REFPB within 2 T_close + T_permit + 5 of the ACT "
     "hold or the last one", "pdm_refresh", HOLD_PB_SIZE),
    ("refresh_hold_ab", "all-bank: forced REFAB within 2 T_close + T_permit + 5 of the ACT hold "
     "or the last one, engine share within 3", "pdm_refresh", HOLD_AB_SIZE),
    ("refresh_hold_reach", "hold harness reaches the longest step, a forced REFPB and REFAB, "
     "a held bank closed at its limit", "pdm_refresh", HOLD_SIZE),
    ("refresh_lev_debt", "refresh debt of a rank within POSTPONE in DQ training with leveling "
     "sessions", "pdm_refresh", LEV_SIZE),
    ("refresh_lev_debt_edge", "refresh debt of a rank within POSTPONE in DQ training with "
     "leveling sessions, per-bank interval of 2 cycles", "pdm_refresh", LEV_EDGE_SIZE),
    ("refresh_lev", "no refresh command to a leveling rank, which takes MRW only, engine share "
     "of an ACT hold within 3 outside leveling", "pdm_refresh", LEV_SIZE),
    ("refresh_lev_reach", "leveling harness reaches an entry, an exit with the margin out, an "
     "exit whose count ends at POSTPONE, a hold and a refresh of the other rank in a session",
     "pdm_refresh", LEV_REACH_SIZE),
    ("refresh_maint", "MRR after an MR4 due, ZQSTART on a ZQ due, ZQLATCH after a ZQSTART, "
     "per rank", "pdm_refresh", MAINT_SIZE),
    ("refresh_maint_reach", "maintenance harness reaches an MRR, ZQSTART and ZQLATCH of each "
     "rank", "pdm_refresh", MAINT_SIZE),
    ("refresh_maint_lev", "no refresh, MRR or ZQ command to a leveling rank, which takes MRW only "
     "and enters with no calibration open, no MRR in DQ training", "pdm_refresh", MAINT_LEV_SIZE),
    ("refresh_maint_lev_reach", "maintenance leveling harness reaches an entry of each rank, a "
     "calibration of the other rank in a session and an exit beside it", "pdm_refresh",
     MAINT_LEV_SIZE),
    ("ecc_tags", "ECC cache line pins, fill and victim owned once",
     "pdm_ecc_tags", TAGS_SIZE),
    ("ecc_tags_reach", "ECC tag harness reaches sharing, eviction, flush and a copy owed",
     "pdm_ecc_tags", TAGS_SIZE),
    ("ecc_tags_copy", "every ECC victim copy owed by a sector write since the line's last one",
     "pdm_ecc_tags", TAGS_SIZE),
    ("ecc_copy", "ECC victim copies done once, in order, with their line held",
     "pdm_ecc_data", "2 copy slots, 16 lines (64 in the design)"),
    ("ecc_copy_reach", "ECC copy harness reaches three copies in flight",
     "pdm_ecc_data", "2 copy slots, 16 lines (64 in the design)"),
    ("ecc_victim", "no ECC line write reaches a line in the copy engine",
     "pdm_ecc_data", "16 lines (64 in the design), 2 copy slots, 4 queued writes"),
    ("ecc_victim_reach",
     "ECC victim harness reaches a write beside a copy and writes held for one",
     "pdm_ecc_data", "16 lines (64 in the design), 2 copy slots, 4 queued writes"),
    ("ecc_queue", "ECC sector writes never dropped, WR hold ends two cycles after a fill "
     "write and lasts at most 2 cycles more than the fill beats on the head's bank, reads "
     "forwarded", "pdm_ecc_data", "4 queued writes, 16 lines (64 in the design)"),
    ("ecc_queue_reach", "ECC queue harness reaches a full queue, a held WR, a hold of the "
     "longest length after four fill beats and a forward from the youngest of two",
     "pdm_ecc_data", "4 queued writes, 16 lines (64 in the design)"),
    ("ecc_withdraw", "scheduler withdraws cache WRs and fill RDs of copied lines",
     "pdm_sched", SCHED_SIZE),
    ("ecc_withdraw_reach", "withdrawal harness reaches a withdrawn cache WR and fill RD",
     "pdm_sched", SCHED_SIZE),
    ("rdret_track", "read tracking FIFO neither loses nor duplicates a record",
     "pdm_dfi_rdret", TRACK_SIZE),
    ("rdret_reach", "read tracking harness reaches a full and a wrapped FIFO",
     "pdm_dfi_rdret", TRACK_SIZE),
    ("lane_window", "write delay of a rank holds while its write data is in flight",
     "pdm_dfi_lane", LANE_SIZE),
    ("lane_reach", "lane harness reaches a done after a burst, a waiting window, training",
     "pdm_dfi_lane", LANE_SIZE),
    ("port_order", "port read bursts of one ID leave R in AR order, whole, with own data",
     "pdm_port_rd", PORT_SIZE),
    ("port_reach", "port read harness reaches a data pair, channel reorder and overtaking",
     "pdm_port_rd", PORT_SIZE),
    ("port_start", "port reads of one ID start and leave R in AR order, each whole",
     "pdm_port_rd", PORT_SIZE),
    ("port_start_reach", "port start harness reaches a ready read held behind its ID",
     "pdm_port_rd", PORT_SIZE),
    ("port_data_bmc", "port R beats carry the marks and beat of the burst they were issued for",
     "pdm_port_rd", PORT_SIZE),
    ("port_data_reach", "port data harness reaches a marked beat of a later line on R",
     "pdm_port_rd", PORT_SIZE),
]


def sby_options(path):
    """Mode, depth and engine line of one .sby file."""
    section = None
    mode, depth, engine = None, None, None
    for line in path.read_text().splitlines():
        line = line.strip()
        head = re.fullmatch(r"\[(\w+)\]", line)
        if head:
            section = head.group(1)
            continue
        if not line or line.startswith("#"):
            continue
        if section == "options":
            key, _, value = line.partition(" ")
            if key == "mode":
                mode = value.strip()
            elif key == "depth":
                depth = int(value)
        elif section == "engines" and engine is None:
            engine = line
    if mode is None or engine is None:
        raise SystemExit(f"{path.name}: no mode or engine")
    return mode, depth, engine


def run_one(name, build, timeout):
    sby = HERE / f"pdm_formal_{name}.sby"
    work = build / name
    log = build / f"{name}.log"
    start = time.monotonic()
    # sby runs in a session of its own, so a time-out also ends its solvers
    with open(log, "w") as out:
        proc = subprocess.Popen(["sby", "-f", "-d", str(work), str(sby)], cwd=ROOT,
                                stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return "TIMEOUT", time.monotonic() - start
    status = work / "status"
    if not status.exists():
        return "ERROR", time.monotonic() - start
    words = status.read_text().split()
    return (words[0] if words else "ERROR"), time.monotonic() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/formal")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("names", nargs="*")
    args = parser.parse_args()

    build = (ROOT / args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    chosen = [p for p in PROOFS if not args.names or p[0] in args.names]
    if not chosen:
        raise SystemExit("no proof selected")

    start = time.monotonic()
    order = sorted(chosen, key=lambda p: -WEIGHT.get(p[0], 0))
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {p[0]: pool.submit(run_one, p[0], build, args.timeout) for p in order}
        results = {name: f.result() for name, f in futures.items()}
    wall = time.monotonic() - start

    rows = []
    for name, prop, unit, size in chosen:
        mode, depth, engine = sby_options(HERE / f"pdm_formal_{name}.sby")
        if mode == "prove":
            reach = f"unbounded (k {depth})" if depth is not None else "unbounded (pdr)"
        elif mode == "cover":
            reach = f"cover, {depth} cycles"
        else:
            reach = f"bounded, {depth} cycles"
        status, seconds = results[name]
        # Only a finished proof counts, any other status fails the target
        result = "pass" if status == "PASS" else f"FAIL ({status.lower()})"
        if name in KNOWN:
            result = ("known issue, fails" if status == "FAIL" else
                      f"FAIL (known issue {status.lower()})")
        rows.append((prop, unit, size, reach, engine, result, f"{seconds:.0f} s"))

    head = ("Property", "Unit", "Size", "Depth", "Engine", "Result", "Time")
    widths = [max(len(r[i]) for r in rows + [head]) for i in range(len(head))]
    print()
    for row in [head, tuple("-" * w for w in widths)] + rows:
        print("| " + " | ".join(c.ljust(w) for c, w in zip(row, widths)) + " |")
    print()
    failed = [r for r in rows if r[5] not in ("pass", "known issue, fails")]
    for name in KNOWN:
        if any(p[0] == name for p in chosen):
            print(f"make formal: known issue {name}: {KNOWN[name]}")
    print(f"make formal: {wall:.0f} s wall time at {args.jobs} jobs")
    if failed:
        print(f"make formal: {len(failed)} of {len(rows)} proofs did not pass")
        return 1
    known = sum(1 for r in rows if r[5] == "known issue, fails")
    print(f"make formal: all {len(rows) - known} proofs passed, {known} known issues failed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
