# Porphyry-DMC

Porphyry-DMC is a dual-channel LPDDR4X memory controller for a 32-bit,
two-rank device at up to 3200 MT/s (12.8 GB/s peak). Four 128-bit AXI4 host
ports and an APB register port run on one controller clock, 400 MHz at the
top set point. Each channel ends at a DFI-style command-level PHY interface at
a 1:4 ratio, where commands and mode-register fields cross by name.

## Block diagram

```
  AXI4 s0..s3            APB
      |                   |
 +----v-----+        +----v-----+      +----------+
 | pdm_port | x4     | pdm_regs |----->| pdm_fsw  |  init and set points
 +----+-----+        +----+-----+      +----+-----+
      | lines per channel |  +--------------+ |
 +----v-----+             +->| pdm_ecc_mode | | sequencer commands
 | pdm_arb  |<- pdm_scrub   +------+-------+ |
 +----+-----+  x2, QoS, aging       |         |
 +----v-----------------------------v---------v----+
 | pdm_chan x2                                     |
 |  pdm_ecc (ECC line cache) --> pdm_sched         |
 |  pdm_sched --> pdm_dfi <-- pdm_refresh          |
 |      ^            |  ^  codec, merge lines      |
 |      +-- pdm_timing  +-- read return to ports   |
 +------------------+------------------------------+
                    | phy0_*, phy1_*
                  PHY (testbench model)
```

## Features

Every feature of the first release, listed in the following table, is in the
RTL, wired into `pdm_top` and tested at the top level by `make test`. CI also
runs `make coverage`, `make mutants` and `make formal`, whose results follow
the performance figures. The block is at release 1.0 with later changes.
The scheduler's starvation bound has a finite figure at every set point: the
head's command is held until it is accepted, the other rank's column commands
are kept off while the head waits for its own, refresh that the debt does not
force yields to a waiting head, and each set point chooses per-bank or
all-bank refresh (TREFI.ALL_BANK). Its proof is a chain of links of which
some are proven and some argued only (see the known issues). Refresh keeps
every rank within the device's burst limit of 128 per-bank refreshes in two
tREFI. DQ training and drift tracking are in the RTL and wired into
`pdm_top`, off from reset, and tested by their unit benches. Refresh, MRR and
ZQ calibration are kept off a rank in write leveling, refresh is pulled in
before every leveling session and oscillator baseline and again at the end of
every DQ training before it is held off, and the trainer's commands inside a
point wait while refresh has a command waiting. After a failed initialization
(INIT_FAIL) refresh stops and no debt is counted until the next start. At the
top level drift tracking is measured from DQ results that software restores,
and the throughput targets hold with it on wherever they hold without it. The
ECC line cache holds 64 lines per channel, the ECC lines of the open row of
every bank of both ranks. With ECC on, the 68 % target is still missed by
sequential in-order streams at a PHY read latency of 30 cycles and by separate
AW and AR queues (known issues). The top-level cases that train DQ
run in `make stress` outside CI, and the accuracy target of DQ training is met
at the top at the reset RUN (measured results). The full-length drift target
was not run (known issues), so no new release is named until that feature
is complete.

| Feature | State |
|---|---|
| Four AXI4 ports: INCR, WRAP, FIXED, narrow, sparse strobes, per-ID order, reorder buffer | implemented |
| QoS arbitration with per-port minimum and aging | implemented |
| 32-entry reordering scheduler with hazard tracking, batching, starvation bound | implemented |
| Read-modify-write for partial writes | implemented |
| Timing engine: every DRAM timing value a per-set-point register, open-page tracking of the eight banks of each rank (no bank groups), read-to-write, write-to-read and rank turnaround | implemented |
| Per-rank mode-register values held for each set point (latency, nWR, ODT of DQ and CA, VREF of DQ and CA) and written into the inactive FSP slot | implemented |
| Per-bank refresh with an all-bank fallback, MR4 polling and derating, periodic ZQ | implemented |
| Register-triggered initialization into the boot set point | implemented |
| APB register map with reset values and access types in `sw/pdm_regs.h`, error logs (ECC counts, first and last error, poison, scrub, DECERR, training failures, switch aborts, fatal cause, refresh debt and its high-water mark), 16 interrupt sources with W1C status and enables, refused second initialization | implemented |
| Inline SECDED ECC over 64-bit words: carve-out, 64-line ECC line cache per channel, read-modify-write with poison, error counts and logs, ECC on and off with flush | implemented |
| Background scrubber per channel: programmed range and interval, lowest priority through the channel pool, corrected write-back only, pause during switches and training | implemented |
| Frequency switching between the four set points: FSP slot writes beside traffic, refresh paydown and hold-off, tFC timed in fixed-point ns, tagged PHY handshake, per-step time-outs, abort through the recovery set point, fatal state, status and interrupts | implemented |
| CA training per channel: command bus training of both ranks on the inactive FSP slot, raw CA path to the PHY, coarse and fine sweep of CA delay and VREF(CA), centring of delay and VREF(CA) in the eye, sessions within the refresh margin, one retry, unusable set points and the CAT_FAIL interrupt, trained values restored by software, training before a switch to an untrained set point | implemented |
| Starvation bound with a finite figure at every set point: held head command, refresh that yields to a waiting head, per-bank or all-bank refresh per set point | implemented |
| DQ training per channel (`pdm_dqtrain` with the shared `pdm_train_sweep`): write leveling in sessions under the refresh margin, read eye and write eye by MPC, coarse and fine sweeps per lane, one VREF(DQ) per rank, oscillator baseline, one retry; sequencer steps at initialization, after a switch and on RETRAIN; DQ registers and interrupts | in RTL and unit benches; at the top level every training case of `make stress` passed at commit b2a05b7 with the accuracy target met, and five of them at commit 0fac5db, whose RTL differs from this landing's in the sequencer's retraining rules and the ECC line cache |
| Drift tracking per channel (`pdm_dqdrift`): DQS oscillator measurements of both ranks at an interval, ahead of the scheduler's commands, correction from the baseline, update windows of the write delay with the write hold in the scheduler, write hold after a switch and after a drift limit, drift limit and interrupt | in RTL and unit benches; measured at the top from restored results, the full-length target not finished in any run (known issues) |

## Build and test

The test command is `make test`. The full per-landing check is `bash .ci/run`,
which installs the Python packages into `build/venv` and runs `make lint`,
`make test`, `make coverage`, `make mutants`, `make elab` and `make formal`.
`make test` is one pytest run that spreads the model, unit and top-level
cases over every core, and idle workers take cases from busy ones. Each model
is built once per run by the first worker that needs it, and the top-level
model keeps only its ports and the few signals that the cases read visible
to the testbench (`dv/tb/pdm_top_visible.vlt`), which lets Verilator optimize
across the design. On this machine `throughput_sp0` took 54 s of CPU time
with that model against 148 s with every signal visible, both runs side by
side. The top-level model compiles with every core unless `PDM_BUILD_JOBS`
sets fewer. Every model of `make test` is built with coverage counters, and
`make coverage` reads the data that it left. `make stress` runs 200 random
frequency switches under traffic with ECC on, the full-length drift cases and
the DQ cases that train at the top, outside CI because of their run time. `make model` runs the Murphi models of the channel ordering protocol,
and `make synth` synthesizes the whole design with the OpenROAD flow for
ASAP7 and times it at the slow corner. `make pnr` lays out each unit with the
same flow, and `make netsim` simulates the synthesized netlist. None of these
is part of CI, because of their tools and run time.

For this landing `bash .ci/run` was run from clean clones with an empty HOME,
on this 8-core machine while a synthesis run, a netlist simulation and
another rehearsal shared it. At commit e010bba, whose RTL, checkers, tests
and harnesses are those of this landing but for the engine and time-out of
the formal runs, `make lint` passed with no warning and `make test` ran 1,347
cases, of which 1,343 passed and four failed as the known failures they are
pinned to (top-level cases listed in the known issues), in 51 min 13 s. An earlier
run at eee0031, which differs only in the case table, passed `make lint`
and failed `make test` on the one case that the 64-line cache had mended
while it was still pinned (`open_rows_random_columns_ecc_on`, 89.5 %), with
1,342 cases passed and four failed as pinned, in 37 min 19 s. In that run's
tree `make coverage` over its data gave 100.0 % of lines (890 of 890) and
100.0 % of branches (1,644 of 1,644), with all 46 cover points hit, `make
mutants` ran 42 mutants in 1,124 s at eight jobs, of which 41 were killed and
one was proved equivalent, and `make elab` passed. `make formal` there failed
one proof, the ECC tags harness, which ran past its then time-out of 600 s
with yices. With bitwuzla, its engine from commit a810de9, and a time-out of
1,200 s, `make formal` at that commit passed all 47 proofs and failed its known
issue as expected, in 433 s at four jobs. After that commit only the
README changed.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, `pdm_top.f` (synthesis file list), `include/` (localparam files), `wrap/` (RAM, FIFO and reset wrappers), `sim/` (simulation models of the RAM macros, `macros.f`) |
| `dv/` | bound checkers (`checkers/`), top-level cocotb testbench with its PHY, LPDDR4X and transaction models (`tb/`), unit benches (`unit/`), formal harnesses (`formal/`), Murphi models (`murphi/`), mutant table and its scripts (`mutants/`), coverage report and exclusions (`coverage/`), netlist testbench (`netsim/`) |
| `doc/` | interface specification, scheduler, ordering models, verification plan, design review |
| `sw/` | C register header `pdm_regs.h` |
| `syn/` | Yosys structural check of the whole design, flow configuration, SDC and timing scripts of `make synth` and `make pnr`, and the readers of their reports |
| `.ci/` | `run`, the continuous integration script |

## Measured results

The throughput and blackout figures below were measured by the cases of
`make test` named beside them, in the CI rehearsal of this landing (section
Build and test), with SP1 to SP3 in all-bank refresh mode. The other figures of this section come from the continuous
integration run at commit 37d5f81, the RTL of release 1.0, or from the
earlier run whose commit is given beside them.
The throughput cases run 20,000 cycles at 3200 MT/s of 64-byte bursts, two
writes to one read with page locality across the four ports. SP0 holds the
minimums of an 8 Gb x16 LPDDR4X-3200 device in 2.5 ns cycles: tRCD 8, tRPpb 8,
tRPab 9, tRAS 17, tRC 24, tRRD 4, tFAW 16, tCCD 4, tRTRS 5, tRTP 5, tWRPRE 16,
tRTW 9, tWTR 12, tWTRR 1 and WL 4, with per-bank refresh (TREFI 195, tRFCpb
56). The ECC-off cases count data beats on both channels. In the first every
port writes a sequential stream through one bank of rank 0 and reads another
through a second bank of its own (banks P and P + 4 for port P), with 16
writes and 8 reads outstanding, so reads and writes never share a bank. In the
second BANK_XOR spreads the streams over every bank of both ranks so that they
collide in banks. In the mixed-stream case every port runs one sequential
stream of single-line bursts through a row of bank P and then the same row of
bank P + 4, each a write with probability 2/3, with 16 writes and 16 reads
outstanding, so reads and writes share rows, and the window starts 3,000
cycles after the traffic. The random-column case runs the ECC-on
traffic at random columns of the open rows, whose ECC lines the ECC line
cache holds, four lines for the open row of each bank. The ECC-on case runs the traffic of
the first and counts only the beats of host lines, not those of ECC fills and
write-backs. The page-hit case counts 5,000 cycles of reads that hit open
rows on all four ports. The two cases with drift tracking on run the traffic
of the first and of the ECC-on case over the same window at the default
interval, with DQT_EN and DRIFT_EN written as the window opens. In the runs
the window held one measurement and one write delay change of every rank,
so it carried the tracking of a 32,768-cycle interval in 20,000 cycles. They
gave the same figures at the earlier commits 47b8f91 and 98e61a2.

The in-order cases run with ROW_BITS 14, two ranks and BANK_XOR clear. Every
port is a master that issues in order, with at most two requests not yet
accepted, AW and AR together, and presents a request only behind requests of
its own kind, so a write held at awready holds back the reads behind it. Its
64-byte INCR bursts take consecutive lines of 16 blocks of 4 KB, row 0 to 7 of
bank 2P and then of bank 2P + 1 of rank 0 in turn for port P, and wrap after
the last block. Each burst is a write with probability 2/3 and carries a
random ID from 0 to 63, with at most 16 writes and 16 reads outstanding. SP0
holds tRC 25, tWTRR 9 and TREFI 192 in these cases and the values above
otherwise. Their set-up gives tRTP 3, tWRPRE 15 and tRFCpb 36, which lie below
the device minimums and are therefore raised to them. The PHY returns read
data 10 cycles after the RD, and the window starts 3,000 cycles after the
traffic. The rows-1 case uses row 0 of each bank only. The ECC-on case counts
host beats as the other ECC-on cases do.

The reported-stream cases (`dv/tb/tests/test_reported_stream.py`) run the
same traffic from a second, independent in-order master (`dv/tb/pdm_tb/inorder.py`),
written from the description of the traffic alone. It keeps at most two
requests not yet accepted, AW and AR together, in the order of one request
sequence. Peak is one data beat per cycle on each channel, and the cases
count the beats on the PHY data ports, a beat of an ECC line being told from
a host beat by the row its RD or WR addressed. The latency-30 case returns
read data 30 cycles after the RD. The split case gives AW and AR a queue of
two each, so that reads never wait behind a write, and its reads then fall
more than a hundred requests behind the writes, so its window carries about
2.6 write beats to one read beat rather than two.

The sequential-stream and open-row cases of the same file program the SP0
values of the set-up as given, tRTP 3, tWRPRE 15 and tRFCpb 36 among them,
and the device model holds those three rules at the programmed values. Their
streams take rows 0 to 7 of bank 2P and then rows 0 to 7 of bank 2P + 1, and
the open-row cases take a random line of row 0 of either bank for every
burst. Every line that a port can reach is written before the traffic
starts, so every read is checked against written data. The latency-30 case
returns the four beats of a RD back to back 30 cycles after it. The other
cases draw each RD's latency from 10 to 30 cycles and leave an idle cycle
between two beats of a RD with probability 0.25 wherever every queued RD can
still end within the 63-cycle limit of the interface specification (Read
data).

| Figure | Case of `make test` | Target | Measured |
|---|---|---|---|
| Data-bus efficiency at 3200 MT/s, ECC off | `throughput_sp0` | 80 % | 93.3 % |
| Data-bus efficiency at 3200 MT/s, ECC off, ports sharing banks | `throughput_sp0_bank_collisions` | 80 % | 93.3 % |
| Data-bus efficiency at 3200 MT/s, ECC off, one mixed stream per port | `throughput_sp0_mixed_stream` | 80 % | 93.4 % |
| Data-bus efficiency at 3200 MT/s, ECC on, host beats only | `ecc_throughput_sp0` | 68 % | 79.2 % |
| Data-bus efficiency at 3200 MT/s, ECC on, host beats only, random columns of open rows | `ecc_throughput_sp0_misses` | 68 % | 70.6 % |
| Data-bus efficiency at 3200 MT/s, ECC off, drift tracking on | `throughput_sp0_tracking` | 80 % | 93.3 % |
| Data-bus efficiency at 3200 MT/s, ECC on, host beats only, drift tracking on | `ecc_throughput_sp0_tracking` | 68 % | 78.1 % |
| Data-bus efficiency at 3200 MT/s, ECC off, in-order masters | `throughput_sp0_in_order` | 80 % | 93.5 % |
| Data-bus efficiency at 3200 MT/s, ECC off, in-order masters, one row per bank | `throughput_sp0_in_order_rows1` | 80 % | 93.5 % |
| Data-bus efficiency at 3200 MT/s, ECC on, host beats only, in-order masters | `ecc_throughput_sp0_in_order` | 68 % | 70.0 % |
| Data-bus efficiency at 3200 MT/s, ECC off, reported stream | `reported_stream_ecc_off` | 80 % | 93.8 % |
| Data-bus efficiency at 3200 MT/s, ECC on, host beats only, reported stream | `reported_stream_ecc_on` | 68 % | 70.1 % |
| Data-bus efficiency at 3200 MT/s, ECC on, host beats only, reported stream, read latency 30 | `reported_stream_ecc_on_latency30` | 68 % | 67.6 %, known failure |
| Data-bus efficiency at 3200 MT/s, ECC on, host beats only, reported stream, separate AW and AR queues | `reported_stream_ecc_on_split` | 68 % | 61.8 %, known failure |
| Data-bus efficiency at 3200 MT/s, ECC off, sequential streams at the given SP0 timing, drawn read latency | `sequential_streams_ecc_off_drawn_latency` | 80 % | 90.4 % |
| Data-bus efficiency at 3200 MT/s, ECC on, host beats only, sequential streams at the given SP0 timing, read latency 30 | `sequential_streams_ecc_on_latency30` | 68 % | 65.7 %, known failure |
| Data-bus efficiency at 3200 MT/s, ECC on, host beats only, sequential streams at the given SP0 timing, drawn read latency | `sequential_streams_ecc_on_drawn_latency` | 68 % | 65.0 %, known failure |
| Data-bus efficiency at 3200 MT/s, ECC off, random lines of open rows at the given SP0 timing, drawn read latency | `open_rows_random_columns_ecc_off` | 80 % | 89.8 % |
| Data-bus efficiency at 3200 MT/s, ECC on, host beats only, random lines of open rows at the given SP0 timing, drawn read latency | `open_rows_random_columns_ecc_on` | 68 % | 89.5 % |

In the random-column case fills and write-backs took 17.4 % of the data
beats, and all beats together 85.4 %. In the open-row case at the given
timing, whose 32 ECC lines per channel stay in the cache after the first
touches, they took 16 beats of the window.
| Page-hit read efficiency at 3200 MT/s | `review_dr6_page_hit_reads` | none | 99.4 % |

The switch case `switch_every_pair` of `make test` walks all twelve ordered
pairs of set points twice under traffic on all four ports. The blackout is
counted on the PHY command ports from the last ACT, RD or WR before the FSP-OP
writes to the first one after them, and the edges of it that fall outside the
tFC interval after the last FSP-OP write must number at most 64 (the figure
the case records for each pair is given). The test set points run at 3200,
1600, 800 and 400 MT/s (SP0 to SP3) with tFC at 250 ns. Drift tracking is
off in this case, so the blackout with tracking on is not measured.

| Blackout edges outside tFC, from \ to | SP0 | SP1 | SP2 | SP3 |
|---|---|---|---|---|
| SP0 | | 40 | 39 | 35 |
| SP1 | 25 | | 30 | 32 |
| SP2 | 32 | 28 | | 27 |
| SP3 | 34 | 28 | 24 | |

The starvation cases `starve_row_misses_sp3_hot` and `starve_row_misses_sp0_hot`
of `make test` run row misses on all four ports with both ranks at the hot
MR4 rate and check every line's wait, from its AW handshake to its WR on the
PHY, against the tabled bound of the scheduler description, which now counts
the commands and WR holds of drift tracking and the victim copies of the
64-line ECC line cache. In the CI rehearsal of this landing the worst waits
were 776 cycles against 370,752 at SP3 and 301 cycles against 414,368 at SP0.

In the CI rehearsal of this landing `switch_refresh_late_before_blackout` reached at most 38
blackout edges outside tFC with at least 335.0 ns from the last refresh
(REFPB, or REFAB at an all-bank set point) to FSP-OP, and in
`switch_hot_long_ack_to_ready` the device model's refresh debt peaked at 44
against its limit of 64 per-bank intervals. `training_hot_long_ack_to_ready`,
with every acknowledge-to-ready gap of the training sessions at 500 ns at the
quarter refresh rate, kept it at 43 and within the device's burst limit.
Every refresh unit case, the 400 MT/s quarter-rate seeds included, keeps the
debt within POSTPONE.

`make stress` requests 200 switches between random set points under random
traffic on all four ports with ECC on, with handshake faults, zero step
time-outs, MR4 changes, refused requests and trainings that pass or fail
injected at random, and the reference model checking every AXI response.
The target is that no transaction is lost, duplicated or silently corrupted
across the 200 switches. A run passes only when all traffic has drained
within its cycle limit and neither the reference model nor the device model
has reported an error. The long run also DQ-trains SP0 to SP2 on the first
switch to each of them, fails some of those trainings with closed lanes, and
drifts every rank under tracking (section Switch stress of the verification
plan). In `make stress` at commit 0fac5db, whose RTL differs from this
landing's in the sequencer's retraining rules and the 64-line ECC line cache,
run at three workers beside three layouts, the CI rehearsal and other runs,
the long run passed in 6,372 s of wall time and gave the figures below, with
no bound checker firing. Earlier runs on other RTL are in the commit history.

| Figure | Measured |
|---|---|
| Switches requested / done / aborted | 200 / 107 / 87 |
| CA trainings / sessions / trainings failed | 9 / 18 / 6 |
| DQ trainings / DQ trainings failed | 5 / 0 |
| MR4 changes / of them during a switch | 42 / 27 |
| Worst blackout edges outside tFC, any pair (limit 64) | 54 (SP0 to SP1) |
| AXI transactions checked / lines read back | 3,558 / 7,314 |

With the scrubbers at interval 0, `scrub_under_traffic` of `make test` runs
the ECC-on throughput traffic at SP0 and measured 77.4 % host-beat efficiency
with 179 scrubs in 20,000 cycles (rehearsal of this landing), against the
ECC-on target of 68 %.

CA training was measured by `make test` against the eye family of the
verification plan. The training engine's unit bench trains 200 random eyes
from fixed seeds, and at the top `training_accuracy_top` trains 12. The
training time is that of `training_every_pair` under traffic, with the
default sweep settings, in the rehearsal at fe4d3f8.

| Figure | Target | Measured |
|---|---|---|
| Trained delay within one tap of the eye centre, unit bench | 95 % | 100.0 % of 200 |
| Trained delay within one tap of the eye centre, top level | 95 % | 100.0 % of 12 |
| Training of SP0 (3200 MT/s), both ranks | none | 2 sessions, 18 to 22 us |
| Training of SP3 (400 MT/s), both ranks | none | 6 sessions, 143 to 144 us |

Drift tracking was measured by the short forms of the drift cases in `make
test` at commit 47b8f91, with the same figures at 98e61a2. They start from DQ results that software restores,
measure every 512 cycles with a RUN of 128 and move the write eye centre by
0.26 tap per measurement, twice the step of the full form (section Targets of
DQ training and drift tracking in the verification plan). The full forms, 200
measurements at the default interval and the fastest ramp, run in `make
stress`, and at commit 0fac5db they had not finished when this landing was
made. The leveling, read-eye and write-eye accuracy at
the top is measured by `dqtrain_accuracy_top` of `make stress`, which trains
SP3 by initialization and SP0 to SP2 by switches at the reset RUN of 256, and
by `dqtrain_accuracy_top_run128`, which trains the same eyes with a RUN of 128
(TPC -2). Both passed at commit b2a05b7, in 4.27 ms and 4.24 ms of simulated
time, run with the other DQ cases of `make stress`, every result equal to the
rule's and every baseline equal to the device's count. That commit's RTL
differs from this landing's in the registered ACT hold of the refresh engine
and the leveling exit's wait for refresh.

| Figure | Case | Target | Measured |
|---|---|---|---|
| Write delay from the moving centre at every WR, 24 measurements per rank | `dqtrain_drift_tracking_short` | within one tap, no WR outside the eye | at most 1 tap, no WR outside the eye |
| Oscillator stops accepted late and measured again | `dqtrain_drift_tracking_short` | none | 12, the latest 56 cycles past RUN |
| WRs outside the eye with DRIFT_EN clear until every centre has passed its half width | `dqtrain_drift_untracked_short` | at least one | 860 in 22,528 cycles |
| Write delay within one tap over 200 measurements at the default interval | `dqtrain_drift_tracking` (`make stress`) | within one tap | not run |
| Leveling, read eye and write eye within one tap of the model's edge or centre, 16 lanes per step and lane | `dqtrain_accuracy_top_run128` (`make stress`) | at least 95 % | 100.0 % for every step and lane (commit b2a05b7) |
| The same at the reset RUN of 256 | `dqtrain_accuracy_top` (`make stress`) | at least 95 % | 100.0 % for every step and lane (commit b2a05b7) |

`make model` checks the Murphi models of the channel ordering protocol. Its
four settings finish with no error found, and its three rule variants fail
with their expected errors (section Results of the channel ordering models,
with the state counts).

`make mutants` runs the release's 42 deliberate test bugs, one-line RTL faults
on lines drawn with `shuf` from a fixed seed, 30 across the units of release
1.0, 6 across the DQ training units in a second draw of their own (section
Mutant table of the verification plan) and 6 in a third draw over the lines
of `rtl/` added or changed since the second draw's commit
(`dv/mutants/draw.py --draw third`, kept in `dv/mutants/draw3.txt`). Each is
applied to its own copy of the tree and run against its unit test, and every
named test also runs once on an unmodified copy. A drawn line deleted by a
later fix is replaced once from the same file and kind with
`dv/mutants/draw.py --replace`, by the same `shuf` procedure.
The deliberate test bugs of the unit benches (`run_mutants.py` in `dv/unit/sched`,
`dv/unit/ecc`, `dv/unit/dfi` and `dv/unit/fsw`) are separate from this table
and are run by hand. `make mutants` and the sequencer bench's runner share
one verdict. A bug is killed only when a case that passed on the unmodified
copy fails, or a case pinned as a known failure fails otherwise than its pin,
so a bug that makes a pinned case pass kills nothing, and a build error, a
time-out or a missing case is no kill. All 42 rows were run together by
`make mutants` in the CI rehearsal of this landing, with eight jobs on a
machine shared with another rehearsal and a synthesis run. The third draw's `fsw_vref_unused_bit` moves a bit of the
reduction that only marks the reserved VREF_CA bits as read for lint, so no
test can see it, and eqy proves the mutated sequencer top equivalent
(`dv/mutants/proofs/fsw_vref_unused_bit.eqy`).

| Figure | Target | Measured |
|---|---|---|
| Mutants killed by their named test | 30 of the first draw, 6 of the second and 6 of the third, at most two waived | 41 of 42 (the 42nd proved equivalent) |
| Survived, proved, waived | no unproved, unwaived survivor | 0, 1, 0 |
| Wall time of `make mutants` | well under 10 min on 8 cores in CI | 1,124 s with 8 jobs on a shared machine |

`make coverage` reads the data that the coverage-built models of `make test`
left. The figures below were measured by `make coverage` over the `make test`
run of the CI rehearsal of this landing.
It found 563 data sets and left out 70 points
under 8 listed exclusions (`dv/coverage/exclusions.txt`, each with its
reason). Line and branch points are those Verilator places, merged over
instances and benches. The targets are 90 % of each over the whole design,
and every cover point of the checkers must be hit.

| Unit | Line points hit | Lines | Branch points hit | Branches |
|---|---|---|---|---|
| arb | 27 / 27 | 100.0 % | 52 / 52 | 100.0 % |
| catrain | 30 / 30 | 100.0 % | 72 / 72 | 100.0 % |
| dfi | 74 / 74 | 100.0 % | 196 / 196 | 100.0 % |
| dqdrift | 56 / 56 | 100.0 % | 76 / 76 | 100.0 % |
| dqtrain | 58 / 58 | 100.0 % | 144 / 144 | 100.0 % |
| ecc | 58 / 58 | 100.0 % | 110 / 110 | 100.0 % |
| fsw | 147 / 147 | 100.0 % | 318 / 318 | 100.0 % |
| port | 69 / 69 | 100.0 % | 148 / 148 | 100.0 % |
| refresh | 120 / 120 | 100.0 % | 143 / 143 | 100.0 % |
| regs | 105 / 105 | 100.0 % | 180 / 180 | 100.0 % |
| sched | 85 / 85 | 100.0 % | 112 / 112 | 100.0 % |
| scrub | 20 / 20 | 100.0 % | 15 / 15 | 100.0 % |
| timing | 25 / 25 | 100.0 % | 44 / 44 | 100.0 % |
| top | 16 / 16 | 100.0 % | 34 / 34 | 100.0 % |
| design | 890 / 890 | 100.0 % | 1644 / 1644 | 100.0 % |

All 46 cover points of the checkers were hit, among them the corner cases of
the verification plan. The last three points that an earlier run missed, in
the DQ trainer, are reached by the dqtrain unit cases `test_empty_code_range`
(a VREF range whose minimum lies above its maximum), `test_no_patterns` and
`test_write_no_common_code` (a write eye with no code common to both lanes).
The branch of the refresh engine that gives a cut-off
calibration its ZQ turn back at a second initialization is reached by the
directed refresh unit case `test_init_cuts_zq`. The scrub position fix
is excluded, because it needs ROW_BITS or TWO_RANKS changed while the
scrubber runs, which the programming rules forbid.

`make synth` was run at commit eee0031, whose RTL is that of this landing. At
the slow corner (WC) with a 2.5 ns clock and 0.5 ns input and output delays,
before placement and with no wire load, it gave the figures of the following
table. The design fails its clock in this run (known issues).

| Figure | Measured |
|---|---|
| Worst setup slack | -202.4 ps |
| Total negative slack | -13,848.7 ps |
| Failing endpoints | 142 |
| Cells, RAM macros included | 701,798 |
| `fakeregfile_128x64` macros | 12 |
| `fakeregfile_64x64` macros | 16 |

Each channel's two ECC cache banks of 256 x 64 take two `fakeregfile_128x64`
each. Of the failing endpoints, 98 lie in pdm_ecc (44 in channel 0 and 54 in
channel 1) and 44 in the pick stage of channel 0. The 20 worst paths all start
at the fill line register of the read return (`dfi_fill_line`) of channel 1,
pass through the fill-beat decode of the tags and through the ECC data unit
(`pdm_ecc_data`, whose line vectors the victim choice reads) into the victim
choice of the 64-line cache, and end in
its victim registers (`ecc_adm_wb_col`, `ecc_adm_wb_row`, `tags_wb_sectors`),
59 to 63 cells deep. The failing paths of the pick stage were not traced.
The URGENT compare of the ACT hold is registered in the refresh engine
(interface specification, Refresh), so no path runs from REF_CFG through that
compare into the scheduler and the pick stage.

The cells of each unit and the worst slack of paths ending there are listed
in the following table, from the same run (cell counts and slacks from the
summary of `make synth`). The cells are those of one instance, and the slack
is the smaller of the instances.

| Unit | Instances | Cells per instance | Worst slack of paths ending there |
|---|---|---|---|
| pdm_port | 4 | 39,009 to 39,270 | +603.0 ps |
| pdm_arb | 2 | 4,018 to 4,187 | +902.1 ps |
| pdm_sched, own logic | 2 | 14,562 to 14,765 | +876.1 ps |
| pdm_sched_adm | 2 | 8,030 to 8,031 | +387.5 ps |
| pdm_age_matrix | 2 | 6,728 to 6,773 | +1115.0 ps |
| pdm_sched_pick | 2 | 35,697 to 35,896 | -55.4 ps |
| pdm_timing | 2 | 29,915 to 30,955 | +810.2 ps |
| pdm_refresh | 2 | 5,018 to 5,282 | +552.2 ps |
| pdm_dfi | 2 | 95,096 to 95,123 | +891.7 ps |
| pdm_ecc | 2 | 29,281 to 29,657 | -202.4 ps |
| pdm_catrain | 2 | 3,977 to 4,010 | +1687.1 ps |
| pdm_dqtrain | 2 | 9,090 to 9,174 | +370.8 ps |
| pdm_dqdrift | 2 | 2,286 to 2,306 | +938.1 ps |
| pdm_regs | 1 | 49,320 | +1128.7 ps |
| pdm_fsw | 1 | 4,063 | +705.5 ps |
| pdm_chan, own logic | 2 | 69 | +1193.4 ps |
| pdm_top level, the scrubbers among it | 1 | 1,954 | +755.6 ps |

The scheduler (pdm_sched with its admission, age matrix and pick stages) has
about 65,000 cells per channel and pdm_dfi about 95,100, so both are laid out
at a reduced size. Each channel registers its own copy of `fsw_tim_load`.
Every RAM behind the wrapper of 4,096 bits or more
is a macro.

The largest flop arrays of the netlist of `make synth` at commit 741284a are listed in
the following table with the reason each stays in flops or would fit a
macro. They were counted on that netlist by `syn/flop_arrays.py`, a script
that no make target runs. The platform's 1R1W macros are
`fakeregfile_128x64`, `fakeregfile_64x64` and `fakeregfile_32x46`, of which
the RAM wrapper uses the first two. The `fakeram7` macros have one port and
no write mask, so none of these arrays, each read and written in one cycle,
can use them.

| Array | Instances | Bits each | Macro fit |
|---|---|---|---|
| Port line FIFO (`u_wr.g_send[].u_line_fifo`), 2 x 608 | 8 | 1,216 | Stays in flops. Two entries are far below the 32 rows of the smallest macro. |
| DFI strobe RAMs (`u_check.u_strb_ram`, `u_wdata.u_strb_ram`), 128 x 16 | 4 | 2,048 | Fits `fakeregfile_128x64` with 48 of its 64 bits unused, so the wrapper keeps it in flops below its 4,096-bit threshold. |
| Merge lines (`u_dfi.u_merge.merge_data_q`), 32 x 128 | 2 | 4,096 | Stays in flops. A copy and a returned beat write two lines in one cycle, which a 1R1W macro cannot take. |
| Stored check bytes (`u_dfi.u_check.chk_store_q`), 128 x 16 | 2 | 2,048 | Stays in flops. Admission and read-modify-write write two beats in one cycle, and a WR reads a whole line while a merge reads one beat. |
| Read track FIFO (`u_rdret.u_track_fifo`), 16 x 111 | 2 | 1,776 | Fits three `fakeregfile_32x46` at half depth with a one-entry read-ahead, but `pdm_fifo` does not go through the RAM wrapper. |
| Port W FIFO and DFI pending FIFO, 4 x 144 | 6 | 576 | Stays in flops. Four entries are too shallow for a macro. |
| ROB output FIFO (`u_rob.u_out_fifo`), 4 x 137 | 4 | 548 | Stays in flops, for the same reason. |
| Scheduler blocker matrix (`u_adm.g_blocker[].blocker_q`), 32 x 32 | 2 | 1,024 | Stays in flops. Every entry reads its row in every cycle. |
| Port line assembly (`u_wr.port_asm_data_q`), 4 x 128 | 4 | 512 | Stays in flops. Beats are written one at a time and the line is read whole. |
| Age matrix (`u_age` cells), 32 x 31 | 2 | 992 | Stays in flops. The pick stage reads every cell in every cycle. |
| Per-entry addresses (`u_sched.sched_addr_q`), 32 x 25 | 2 | 800 | Stays in flops. The address of every entry is read in every cycle for the bank and row checks. |
| Set-point register copies (`u_regs.u_sp` slots), 4 set points | 1 | 1,584 | Stays in flops. The running and the target set point are each read whole in every cycle, and four rows are too few for a macro. |
| Starvation counters (`u_sched.sched_wait_q`), 32 x 16 | 2 | 512 | Stays in flops. Every waiting entry counts down in every cycle. |

### Unit layout

`make pnr` lays out each unit alone with the stock OpenROAD flow for ASAP7,
from one set of flow settings (`syn/pnr.mk`) and one SDC (`syn/pnr.sdc`). The
clock is 2.5 ns and every port but the clock carries a 0.5 ns input or output
delay for setup. For hold an input carries 32 ps, the fastest clock-to-Q of
the platform's flops, and an output zero. Every port delay is counted from
the clock arrival at one flop of the unit (the first flop clock pin by name),
because the flops of a neighbouring unit take their clock from the same tree,
so neither an input nor an output is credited or charged the unit's clock
insertion delay. The skew between that flop and a neighbour's is left to the
clock tree of `pdm_top`, which is not laid out. `rst_n` comes from the reset
synchronizer of `pdm_top` and is released on a `clk` edge, so its release is
timed as recovery and removal at every asynchronous clear on the reset tree
that the flow builds. A unit of fewer than 40,000 cells is laid out
whole, and a larger one at a reduced size set by its parameters. After the
final stage the routed design is timed on the extracted parasitics at the
slow (WC) and fast (BC) corners, and `make pnr-summary` reads the flow's
reports into the table below. It fails on a missing report, section or line
it cannot parse. A unit passes with every signal net routed, no violation
left by the detail router, and no negative setup, hold, recovery or removal
slack at either corner, with at least one recovery and one removal check.

The constraints of `syn/pnr.sdc` time the release of `rst_n` and give every
port a hold minimum counted from the reference flop's clock, so the earlier
layouts further below do not meet the present sign-off. The runs made under
the present constraints are listed in the following table, made by `make pnr`
at the commit given and tabled by `make pnr-summary`. With the port delays
counted from the reference flop, the clock tree step found no hold violation
in pdm_scrub and pdm_sched and 265 in pdm_port, all at the RAM macros' pins
and repaired with 660 buffers, where the earlier minimum against an ideal
clock had stopped pdm_port and pdm_fsw at the resizer's buffer limit. The RTL
of pdm_scrub, pdm_arb and pdm_catrain is unchanged from 2242a60 to this
landing but for new constants in the shared include file, that of pdm_dqdrift
from be0e894 and that of pdm_timing from b2a05b7, pdm_refresh and pdm_dqtrain
were laid out with the RTL of this landing (1735b45) and pdm_fsw with that of
4287485, also the RTL of this landing. pdm_ecc was laid out at 0fac5db with
the earlier 16-line ECC line cache, so its row is not that of this landing.
pdm_sched, pdm_dfi and pdm_ecc carry the wider ECC line index of the 64-line
cache and were not laid out with it. pdm_port and pdm_regs, whose RTL is
unchanged from 0fac5db to this landing, were started with it and stopped in
the first pass of their detail route (at 10 % and 40 %, at 7.2 GB and 10.7 GB
of memory) to leave memory for the CI rehearsal, so they were not laid out
under these constraints either. Slacks are the worst slack and the total
negative slack in picoseconds.

| Unit | Commit | Die area (um2) | Cells | Unrouted nets | DRC | WC setup | WC hold | WC recovery | WC removal | BC setup | BC hold | BC recovery | BC removal | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|---|---|---|
| pdm_scrub | 2242a60 | 329 | 1,114 | 0 | 0 | +1198.3 / 0.0 | +30.1 / 0.0 | +1845.7 / 0.0 | +31.2 / 0.0 | +1419.4 / 0.0 | +31.3 / 0.0 | +1929.8 / 0.0 | +29.8 / 0.0 | pass |
| pdm_arb | 2242a60 | 1,409 | 5,422 | 0 | 0 | +71.0 / 0.0 | +43.6 / 0.0 | +1676.5 / 0.0 | +13.2 / 0.0 | +810.5 / 0.0 | +34.1 / 0.0 | +1820.3 / 0.0 | +22.4 / 0.0 | pass |
| pdm_catrain | 2242a60 | 1,501 | 4,353 | 0 | 0 | +1185.5 / 0.0 | +20.0 / 0.0 | +1675.8 / 0.0 | +30.1 / 0.0 | +1600.9 / 0.0 | +25.4 / 0.0 | +1830.4 / 0.0 | +31.4 / 0.0 | pass |
| pdm_refresh | 1735b45 | 1,614 | 5,717 | 0 | 0 | +330.3 / 0.0 | +21.0 / 0.0 | +1551.5 / 0.0 | +25.0 / 0.0 | +1164.0 / 0.0 | +25.1 / 0.0 | +1755.9 / 0.0 | +29.8 / 0.0 | pass |
| pdm_fsw | 4287485 | 1,353 | 4,960 | 0 | 0 | +944.0 / 0.0 | +15.9 / 0.0 | +1454.6 / 0.0 | +34.0 / 0.0 | +1495.5 / 0.0 | +22.6 / 0.0 | +1734.7 / 0.0 | +35.4 / 0.0 | pass |
| pdm_timing | b2a05b7 | 10,811 | 28,113 | 0 | 0 | +1050.0 / 0.0 | +36.8 / 0.0 | +1254.6 / 0.0 | +30.1 / 0.0 | +1532.7 / 0.0 | +23.4 / 0.0 | +1587.3 / 0.0 | +32.9 / 0.0 | pass |
| pdm_dqdrift | be0e894 | 935 | 3,211 | 0 | 0 | +981.7 / 0.0 | +27.0 / 0.0 | +1705.3 / 0.0 | +28.2 / 0.0 | +1425.8 / 0.0 | +27.4 / 0.0 | +1854.5 / 0.0 | +28.3 / 0.0 | pass |
| pdm_dqtrain | 1735b45 | 3,282 | 10,145 | 0 | 0 | +1031.1 / 0.0 | +13.3 / 0.0 | +1529.5 / 0.0 | +26.2 / 0.0 | +1359.5 / 0.0 | +16.0 / 0.0 | +1742.5 / 0.0 | +25.2 / 0.0 | pass |
| pdm_ecc | 0fac5db | 5,046 | 13,259 | 0 | 0 | +72.3 / 0.0 | +20.5 / 0.0 | +1314.5 / 0.0 | +27.0 / 0.0 | +1027.3 / 0.0 | +15.0 / 0.0 | +1630.2 / 0.0 | +31.8 / 0.0 | pass |

The earlier layouts were made under constraints with a 0.5 ns hold minimum
on every port and `rst_n` as a false path. They were made by `make pnr` at the
commit given for each and tabled by `make pnr-summary` at that commit. The ECC
unit of those commits and the DFI unit hold two RAM macros each and the port
four. The 64-line ECC unit holds four `fakeregfile_128x64`. The flow settings of
those commits differ in the scheduler's size, the RTL folder and, from
ec30fc3, a core utilization of 30 % instead of 40 % for pdm_port, pdm_sched,
pdm_timing, pdm_dfi and pdm_regs. The RTL of pdm_arb and pdm_scrub is unchanged
from its layout commit to this landing.

| Unit | Commit | Size | Die area (um2) | Cells | Unrouted nets | DRC | WC setup | WC hold | BC setup | BC hold | Result |
|---|---|---|---|---|---|---|---|---|---|---|---|
| pdm_arb | 512b7b9 | whole | 1,409 | 5,416 | 0 | 0 | +76.6 / 0.0 | +91.0 / 0.0 | +812.1 / 0.0 | +42.5 / 0.0 | pass |
| pdm_scrub | 512b7b9 | whole | 329 | 1,114 | 0 | 0 | +1285.4 / 0.0 | +85.0 / 0.0 | +1419.3 / 0.0 | +39.9 / 0.0 | pass |
| pdm_fsw | 240c2cb | whole | 1,195 | 4,271 | 0 | 0 | +969.6 / 0.0 | +76.4 / 0.0 | +1505.3 / 0.0 | +34.7 / 0.0 | pass |
| pdm_ecc | 240c2cb | whole | 4,677 | 11,977 | 0 | 0 | +245.8 / 0.0 | +83.5 / 0.0 | +1056.0 / 0.0 | +39.4 / 0.0 | pass |
| pdm_refresh | 741284a | whole | 1,410 | 4,969 | 0 | 0 | +635.5 / 0.0 | +52.6 / 0.0 | +1207.7 / 0.0 | +22.5 / 0.0 | pass |
| pdm_timing | 741284a | whole | 10,686 | 27,682 | 0 | 0 | +1159.5 / 0.0 | +83.3 / 0.0 | +1607.8 / 0.0 | +35.7 / 0.0 | pass |
| pdm_regs | ec30fc3 | whole | 10,099 | 27,120 | 0 | 0 | +1127.9 / 0.0 | +80.8 / 0.0 | +1445.9 / 0.0 | +37.6 / 0.0 | pass |
| pdm_catrain | 82d2665 | whole | 1,496 | 4,363 | 0 | 0 | +1394.5 / 0.0 | +80.0 / 0.0 | +1712.6 / 0.0 | +37.4 / 0.0 | pass |
| pdm_port | 82d2665 | whole | 19,932 | 38,504 | 0 | 0 | +547.5 / 0.0 | +81.7 / 0.0 | +1363.3 / 0.0 | +34.2 / 0.0 | pass |
| pdm_sched | 82d2665 | 16 entries (8 host, 8 channel) | 11,433 | 30,863 | 0 | 0 | +351.2 / 0.0 | +86.1 / 0.0 | +1050.9 / 0.0 | +39.4 / 0.0 | pass |
| pdm_dfi | 82d2665 | 8 entries, 2 merge lines | 17,303 | 35,617 | 0 | 0 | +851.3 / 0.0 | +69.3 / 0.0 | +1330.3 / 0.0 | +29.9 / 0.0 | pass |
| pdm_dqdrift | 6e7167e | whole | 809 | 2,750 | 0 | 0 | +1086.8 / 0.0 | +77.8 / 0.0 | +1396.5 / 0.0 | +36.6 / 0.0 | pass |
| pdm_dqtrain | 6e7167e | whole | 3,291 | 10,174 | 0 | 0 | +1185.6 / 0.0 | +77.3 / 0.0 | +1347.6 / 0.0 | +35.5 / 0.0 | pass |

Note that the fast-corner
library of the flow's ASAP7 release lacks some timing arcs of the XOR, XNOR
and half-adder cells of the slow-corner library (warning STA-1111), so the
BC figures of paths through those arcs do not come from the fast library.
The RAM macros have only a typical-corner Liberty view, which stands in at
both corners.

### Netlist simulation

`make netsim` runs the synthesized netlist of `pdm_top` in Icarus with the
flow's ASAP7 cell models and the macro models of `rtl/sim`. Every flop and
macro word starts at X, with no random initial values. The reset check
(`dv/netsim/pdm_netsim_tb.v`) holds reset for eight cycles and then requires
every control output to be known on each of the next sixteen cycles: the AXI
valids and readies of the four ports, PREADY and PSLVERR, the PHY command,
command valid, write valid and CA valid, CKE and RESET_n of both channels,
the frequency request and its set point, and the interrupt. The cocotb case
`smoke_all_ports` of the top-level testbench then runs on the netlist through
`dv/netsim/test_netsim.py`. Icarus ignores the specify blocks of the cell
models, so the netlist is simulated without delays or timing checks.

On the netlist of `make synth` at commit eee0031, whose RTL is that of this
landing, the reset check of `make netsim` passed, with no unknown sample in
the 16 cycles after release, and `smoke_all_ports` passed on the netlist in
1,792 s, the whole target taking 46 minutes beside a CI rehearsal. The figures
below were measured by `make netsim` at commit 741284a on the netlist of
`make synth` at the same commit, the RTL of release 1.0.

| Step | Result | Wall time |
|---|---|---|
| Build and run of the reset check | pass, no unknown sample in the 16 cycles after release | 71 s |
| Build for cocotb | done | 44 s |
| `smoke_all_ports`, 35,750 ns (14,300 cycles) | pass | 638 s |
| Whole of `make netsim` | pass | 12 min 33 s, 6.8 GB peak memory |

## Formal proofs

`make formal` runs the SymbiYosys proofs of `dv/formal` and fails if any of
them fails, is left undecided or passes its time-out of 1,200 s. Every proof is
unbounded except the port read order and data proofs, the per-bank ACT hold
step, the debt run across quiesces and the refresh runs beside write
leveling, which are bounded runs from reset.
Each proof has a cover run beside it, which fails unless the harness reaches
every one of its cover statements. Every proven property also has a
concurrent SVA twin in a bound checker that runs in `make test`, except the
ACT hold step itself, whose figure belongs to the harness's timing, and for
which the refresh checker asserts the engine's share instead. One run, the
refresh debt across quiesces, fails today and is kept as a known issue that
does not fail the target.

The PDR proofs of the refresh engine run with the anytime schedule of ABC
off (`abc pdr -l`, whose option turns off the schedule that sby adds),
because with it their run time changed from run to run of the same design,
from under 40 s to more than 600 s. Their run time still changes widely with small
changes to the netlist. The refresh hold harness therefore takes the ACT hold
as the compare of the present debt, and `refresh_level` proves that the
engine's registered hold equals that compare while URGENT is unchanged, which
the harness holds.

The leveling harnesses drive the DQ trainer's side of the refresh engine
(`fsw_dqt_busy`, `dqt_lev_hold` and the trainer's MRW and MPC commands in the
command slot) from free inputs. They are constrained only by what the
interface specification (DQ training and drift tracking, sections Write
leveling and Sequencing, and Refresh) promises of the trainer, and each
assumption quotes the sentence it models. The maintenance harness with
leveling proves the rules of a rank in leveling without a bound, with MR4
polling and ZQ calibration running. The debt limit and the engine's share of
an ACT hold beside leveling sessions are bounded runs, because PDR was left
undecided after four to ten minutes in every form that was tried. The engine
share holds only with a rank in leveling exempt, as the refresh checker counts
it, and a run of the same harness without the exemption (EXEMPT 0, outside
`make formal`) fails in frame 16. The debt runs take the tap rule of the
interface specification (DQ training and drift tracking, Write leveling) as
written. A tap, its exit MRW and the cycles until the rank's first refresh can
reach the command port, max(4, tMRD) + 1 cycles after the exit, end within
POSTPONE. The harness's permits stand for a tMRD of 5, so the debt at each
exit plus the ticks of the six cycles from it stays within POSTPONE.
`refresh_lev_debt` runs at a per-bank interval of six cycles, the quarter rate
of SP3 in the test configuration, and `refresh_lev_debt_edge` at two cycles,
the shortest of the harness, where three ticks can fall in that count. With
the count cut to five cycles the edge run fails in frame 26, because a REFAB
of the other rank is picked ahead of the rank's first one, and with four
cycles it fails in frame 24, because the rank's permit is not up before the
fifth cycle. Neither of these shortened runs is part of `make formal`.

The results of `make formal` at commit a810de9, whose RTL and harnesses are
those of this landing, are listed in the following table. Four proofs ran in
parallel on the 8-core machine beside a CI rehearsal and a netlist
simulation. The whole target took 433 s of wall time, and the proof times add
up to 1,668 s. `run.py` starts the longest proofs first. The
verification plan gives the sizes, the reasons they are enough, the
assumptions and the properties that are not proven yet.

| Property | Unit | Size | Depth | Engine | Result | Time | Make target |
|---|---|---|---|---|---|---|---|
| scheduler entries neither lost nor duplicated, no WR to a held rank | `pdm_sched` | 10 entries (2 host, 8 channel), free WR hold per rank | unbounded (k 5) | smtbmc bitwuzla | pass | 68 s | make formal |
| scheduler harness reaches reuse, every release and a WR withdrawn by its hold | `pdm_sched` | 10 entries (2 host, 8 channel), free WR hold per rank | cover, 12 cycles | smtbmc yices | pass | 55 s | make formal |
| scheduler entries urgent within SCHED_STARVE in age order, blockers older | `pdm_sched` | 4 entries (2 host, 2 channel), T_x 2, M F Q 2, T_ref U 4, SCHED_STARVE up to 3, free WR hold per rank | unbounded (k 5) | smtbmc yices | pass | 13 s | make formal |
| starvation harness reaches an urgent head and a long wait | `pdm_sched` | 4 entries (2 host, 2 channel), T_x 2, M F Q 2, T_ref U 4, SCHED_STARVE up to 3, free WR hold per rank | cover, 30 cycles | smtbmc yices | pass | 59 s | make formal |
| scheduler head as described, keeps bank and direction, wins its pick, gives way, a held WR exempt from its candidate and the rank mask | `pdm_sched` | 4 entries (2 host, 2 channel), T_x 2, M F Q 2, T_ref U 4, SCHED_STARVE up to 3, free WR hold per rank | unbounded (k 5) | smtbmc yices | pass | 16 s | make formal |
| scheduler head's command accepted within 12 counted cycles of its permit, count ended while its WR is held | `pdm_sched` | 4 entries (2 host, 2 channel), T_x 2, M F Q 2, T_ref U 4, SCHED_STARVE up to 3, free WR hold per rank | unbounded (k 11) | smtbmc yices | pass | 66 s | make formal |
| head harness reaches a row miss, refresh in its slot, a withdrawn head, every rule, a held WR turned to and accepted | `pdm_sched` | 4 entries (2 host, 2 channel), T_x 2, M F Q 2, T_ref U 4, SCHED_STARVE up to 3, free WR hold per rank | cover, 20 cycles | smtbmc yices | pass | 48 s | make formal |
| timing permits rise within their longest rule, never before the shortest, fall only at a command | `pdm_timing` | spacing registers up to 7, DERATE up to 3, commands to every bank, permits of bank 0 of each rank and MPC permits | unbounded (k 10) | smtbmc yices | pass | 30 s | make formal |
| timing harness reaches a rise at the longest and a derated rule, and falls | `pdm_timing` | spacing registers up to 7, DERATE up to 3, commands to every bank, permits of bank 0 of each rank and MPC permits | cover, 14 cycles | smtbmc yices | pass | 41 s | make formal |
| forced refresh of a rank within its ticks plus POSTPONE - URGENT + 1, refresh yields to a waiting head | `pdm_refresh` | TREFI 2 to 7, POSTPONE up to 15, two ranks, either refresh mode, no MR4, ZQ or pull-in | unbounded (pdr) | abc pdr -l | pass | 40 s | make formal |
| refresh harness reaches forced bursts, a yield and the unforced REFPB of a wait | `pdm_refresh` | TREFI 2 to 7, POSTPONE up to 15, two ranks, either refresh mode, no MR4, ZQ or pull-in | cover, 24 cycles | smtbmc yices | pass | 17 s | make formal |
| ACT hold from its flop equals the URGENT compare of the present debt while URGENT is unchanged | `pdm_refresh_rank` | one rank, every input free | unbounded (k 2) | smtbmc yices | pass | 1 s | make formal |
| hold level harness reaches a hold and a hold that lags a URGENT change | `pdm_refresh_rank` | one rank, every input free | cover, 24 cycles | smtbmc yices | pass | 1 s | make formal |
| refresh debt of a rank within POSTPONE while traffic runs | `pdm_refresh` | TREFI 12 to 15, POSTPONE up to 15, one rank, rows in banks 0 and 1, either refresh mode, T_close 2, T_permit 2, no MR4, ZQ, pull-in or quiesce | unbounded (pdr) | abc pdr -l | pass | 41 s | make formal |
| refresh debt of a rank within POSTPONE across quiesces that end at POSTPONE | `pdm_refresh` | TREFI 12, POSTPONE 8, one rank, rows in banks 0 and 1, either refresh mode, T_close 2, T_permit 2, quiesces while the debt is below POSTPONE | bounded, 120 cycles | abc bmc3 | known issue, fails | 63 s | make formal |
| per-bank: engine share of an ACT hold step within 3 owed cycles | `pdm_refresh` | TREFI 12, POSTPONE up to 11, one rank, rows in banks 0 and 1, per-bank mode, T_close 2, T_permit 2, no MR4, ZQ, pull-in or quiesce | unbounded (pdr) | abc pdr -l | pass | 13 s | make formal |
| per-bank: forced REFPB within 2 T_close + T_permit + 5 of the ACT hold or the last one | `pdm_refresh` | TREFI 12, POSTPONE up to 11, one rank, rows in banks 0 and 1, per-bank mode, T_close 2, T_permit 2, no MR4, ZQ, pull-in or quiesce | bounded, 100 cycles | abc bmc3 | pass | 36 s | make formal |
| all-bank: forced REFAB within 2 T_close + T_permit + 5 of the ACT hold or the last one, engine share within 3 | `pdm_refresh` | TREFI 12, POSTPONE up to 11, one rank, rows in banks 0 and 1, all-bank mode, T_close 2, T_permit 2, no MR4, ZQ, pull-in or quiesce | unbounded (pdr) | abc pdr -l | pass | 14 s | make formal |
| hold harness reaches the longest step, a forced REFPB and REFAB, a held bank closed at its limit | `pdm_refresh` | TREFI 12 to 15, POSTPONE up to 15, one rank, rows in banks 0 and 1, either refresh mode, T_close 2, T_permit 2, no MR4, ZQ, pull-in or quiesce | cover, 40 cycles | smtbmc yices | pass | 11 s | make formal |
| refresh debt of a rank within POSTPONE in DQ training with leveling sessions | `pdm_refresh` | TREFI 24, POSTPONE up to 15, two ranks, either refresh mode, T_permit 2, one DQ training, debt within POSTPONE up to 6 cycles after a leveling exit, no MR4, ZQ, pull-in or hold-off | bounded, 56 cycles | abc bmc3 | pass | 34 s | make formal |
| refresh debt of a rank within POSTPONE in DQ training with leveling sessions, per-bank interval of 2 cycles | `pdm_refresh` | TREFI 8, POSTPONE up to 15, two ranks, either refresh mode, T_permit 2, one DQ training, debt within POSTPONE up to 6 cycles after a leveling exit, no MR4, ZQ, pull-in or hold-off | bounded, 40 cycles | abc bmc3 | pass | 77 s | make formal |
| no refresh command to a leveling rank, which takes MRW only, engine share of an ACT hold within 3 outside leveling | `pdm_refresh` | TREFI 24, POSTPONE up to 15, two ranks, either refresh mode, T_permit 2, one DQ training, debt within POSTPONE up to 6 cycles after a leveling exit, no MR4, ZQ, pull-in or hold-off | bounded, 32 cycles | abc bmc3 | pass | 23 s | make formal |
| leveling harness reaches an entry, an exit with the margin out, an exit whose count ends at POSTPONE, a hold and a refresh of the other rank in a session | `pdm_refresh` | TREFI 8 to 24, POSTPONE up to 15, two ranks, either refresh mode, T_permit 2, one DQ training, debt within POSTPONE up to 6 cycles after a leveling exit, no MR4, ZQ, pull-in or hold-off | cover, 24 cycles | smtbmc yices | pass | 19 s | make formal |
| MRR after an MR4 due, ZQSTART on a ZQ due, ZQLATCH after a ZQSTART, per rank | `pdm_refresh` | MR4_INTERVAL and ZQ_INTERVAL up to 7, TREFI 2 to 7, two ranks, refresh on or off, no pull-in | unbounded (pdr) | abc pdr -l | pass | 6 s | make formal |
| maintenance harness reaches an MRR, ZQSTART and ZQLATCH of each rank | `pdm_refresh` | MR4_INTERVAL and ZQ_INTERVAL up to 7, TREFI 2 to 7, two ranks, refresh on or off, no pull-in | cover, 24 cycles | smtbmc yices | pass | 9 s | make formal |
| no refresh, MRR or ZQ command to a leveling rank, which takes MRW only and enters with no calibration open, no MRR in DQ training | `pdm_refresh` | MR4_INTERVAL and ZQ_INTERVAL up to 7, TREFI 2 to 7, two ranks, refresh on or off, traffic or DQ training with leveling, no pull-in | unbounded (pdr) | abc pdr -l | pass | 5 s | make formal |
| maintenance leveling harness reaches an entry of each rank, a calibration of the other rank in a session and an exit beside it | `pdm_refresh` | MR4_INTERVAL and ZQ_INTERVAL up to 7, TREFI 2 to 7, two ranks, refresh on or off, traffic or DQ training with leveling, no pull-in | cover, 24 cycles | smtbmc yices | pass | 16 s | make formal |
| ECC cache line pins, fill and victim owned once | `pdm_ecc_tags` | 16 lines (64 in the design) | unbounded (k 3) | smtbmc bitwuzla | pass | 16 s | make formal |
| ECC tag harness reaches sharing, eviction, flush and a copy owed | `pdm_ecc_tags` | 16 lines (64 in the design) | cover, 12 cycles | smtbmc yices | pass | 11 s | make formal |
| every ECC victim copy owed by a sector write since the line's last one | `pdm_ecc_tags` | 16 lines (64 in the design) | unbounded (k 3) | smtbmc yices | pass | 5 s | make formal |
| ECC victim copies done once, in order, with their line held | `pdm_ecc_data` | 2 copy slots, 16 lines (64 in the design) | unbounded (k 4) | smtbmc yices | pass | 2 s | make formal |
| ECC copy harness reaches three copies in flight | `pdm_ecc_data` | 2 copy slots, 16 lines (64 in the design) | cover, 24 cycles | smtbmc yices | pass | 2 s | make formal |
| no ECC line write reaches a line in the copy engine | `pdm_ecc_data` | 16 lines (64 in the design), 2 copy slots, 4 queued writes | unbounded (k 4) | smtbmc yices | pass | 3 s | make formal |
| ECC victim harness reaches a write beside a copy and writes held for one | `pdm_ecc_data` | 16 lines (64 in the design), 2 copy slots, 4 queued writes | cover, 16 cycles | smtbmc yices | pass | 4 s | make formal |
| ECC sector writes never dropped, WR hold ends two cycles after a fill write and lasts at most 2 cycles more than the fill beats on the head's bank, reads forwarded | `pdm_ecc_data` | 4 queued writes, 16 lines (64 in the design) | unbounded (k 4) | smtbmc yices | pass | 4 s | make formal |
| ECC queue harness reaches a full queue, a held WR, a hold of the longest length after four fill beats and a forward from the youngest of two | `pdm_ecc_data` | 4 queued writes, 16 lines (64 in the design) | cover, 16 cycles | smtbmc yices | pass | 3 s | make formal |
| scheduler withdraws cache WRs and fill RDs of copied lines | `pdm_sched` | 10 entries (2 host, 8 channel), free WR hold per rank | unbounded (k 1) | smtbmc yices | pass | 18 s | make formal |
| withdrawal harness reaches a withdrawn cache WR and fill RD | `pdm_sched` | 10 entries (2 host, 8 channel), free WR hold per rank | cover, 8 cycles | smtbmc yices | pass | 27 s | make formal |
| read tracking FIFO neither loses nor duplicates a record | `pdm_dfi_rdret` | 16 records (full depth) | unbounded (k 3) | smtbmc yices | pass | 21 s | make formal |
| read tracking harness reaches a full and a wrapped FIFO | `pdm_dfi_rdret` | 16 records (full depth) | cover, 24 cycles | smtbmc yices | pass | 11 s | make formal |
| write delay of a rank holds while its write data is in flight | `pdm_dfi_lane` | 2 ranks, WL up to 255 (full size) | unbounded (k 4) | smtbmc yices | pass | 1 s | make formal |
| lane harness reaches a done after a burst, a waiting window, training | `pdm_dfi_lane` | 2 ranks, WL up to 255 (full size) | cover, 24 cycles | smtbmc yices | pass | 1 s | make formal |
| port read bursts of one ID leave R in AR order, whole, with own data | `pdm_port_rd` | 2 IDs, 32 ROB slots, 8 bursts (full size) | bounded, 12 cycles | abc bmc3 | pass | 114 s | make formal |
| port read harness reaches a data pair, channel reorder and overtaking | `pdm_port_rd` | 2 IDs, 32 ROB slots, 8 bursts (full size) | cover, 20 cycles | smtbmc yices | pass | 230 s | make formal |
| port reads of one ID start and leave R in AR order, each whole | `pdm_port_rd` | 2 IDs, 32 ROB slots, 8 bursts (full size) | unbounded (k 3) | smtbmc yices | pass | 28 s | make formal |
| port start harness reaches a ready read held behind its ID | `pdm_port_rd` | 2 IDs, 32 ROB slots, 8 bursts (full size) | cover, 20 cycles | smtbmc yices | pass | 118 s | make formal |
| port R beats carry the marks and beat of the burst they were issued for | `pdm_port_rd` | 2 IDs, 32 ROB slots, 8 bursts (full size) | bounded, 13 cycles | abc bmc3 | pass | 108 s | make formal |
| port data harness reaches a marked beat of a later line on R | `pdm_port_rd` | 2 IDs, 32 ROB slots, 8 bursts (full size) | cover, 20 cycles | smtbmc yices | pass | 119 s | make formal |

The end-to-end starvation bound is not among them. Its links that are proven
are urgency and age order, the head lemmas and hand-over, the head step, the
timing permit contract, the forced refresh count with the yield, the debt
limit without a quiesce, the ACT hold step in all-bank mode and its engine
share in both modes, the MRR and ZQ counts, and the ECC copy count of
`pdm_ecc_tags`. The per-bank ACT hold step is a bounded run. The links that
remain argued are listed in the known issues.

## Known issues

| Item | Reason |
|---|---|
| Timing reload and running rules | A timing reload clears every spacing counter, so a rule still running at a reload (tZQLAT after a ZQLATCH, for example) would not be timed. The wait at the end of a DQ training and the load of the recovery clock after an abort wait until `tim_spacing_busy` is low on both channels, and the loads of a switch and of a CA training session follow tFC, which is longer than every rule that can still run then. The bound timing checker asserts at every load outside the DRAM reset steps that no rule is still running (`a_load_no_rule_running`) and that a low `tim_spacing_busy` leaves no rule running past the next cycle (`a_spacing_idle_sound`). The load of a second initialization may come while a calibration or refresh of the old DRAM is open, which its DRAM reset has already ended, so the checker forgets those at the start of the sequence. The switch and session loads are not gated by `tim_spacing_busy` and rely on tFC alone. |
| Refresh pull-in bound | The pull-in escalation (section 5.3 of the interface specification) settles every rank within its stated bound only when held banks close within three per-bank intervals and no MRR or ZQ calibration is open on the rank. The refresh checker allows every bank to be held in any pull-in, because the escalation is internal. After a rate increase the cut of the tick count can lag the device by less than one tick. Between acknowledge and ready the count runs ahead of the device by what each edge falls short of the longest period, by design. |
| Switch checks the tests cannot make | Row streams held on one bank raise the refresh debt at a request to 40 (`switch_refresh_debt_high`), but not above URGENT, because refresh then takes priority over the stream, and the case reads the device model's debt and loads only rank 0. The DR-18 case requires a refresh in the paydown of at least half its switches (REFPB, or REFAB where the old set point refreshes all banks) but cannot place one in the last possible cycle. For the READY time-out only the lower bound of the time-out window is checked. Each switch case runs one seed. |
| Switch time-outs and refresh | A step time-out or a fatal state longer than the refresh budget (POSTPONE plus eight per-bank intervals, at the running rate) lets the refresh debt pass its limit, because nothing is refreshed while traffic is stopped. The interface specification states the programming rule. |
| Refresh burst limit | Refresh holds every rank within the device's burst limit of 128 per-bank refreshes in two tREFI by a burst credit counted in steps of TREFI + 1 cycles (interface specification, Refresh), and `a_refresh_burst` of the refresh checker counts every window of 16 steps. `training_hot_long_ack_to_ready`, whose paydowns before and after a training session of 660 ns at SP0 took 136 per-bank refreshes of a rank in 2 x tREFI without the credit, passed with the credit in a run of the training, refresh and urgent cases of `make test`, two at a time, with a peak device debt of 43 against 64, and is no longer a known failure. The credit slows paydowns at the quarter rate. In that run the training of SP0 from SP3 took 70.6 us against 40.0 us without the credit, and that of SP3 from SP0 451.5 us against 289.0 us. The refresh unit case `test_burst_short_session` took 136 per-bank refreshes in 16 steps without the credit and peaks at 128 with it. The pull-in time with the credit is computed from the rules, not measured, and the credit is not consulted at RATE_1X and slower outside clock changes. A refresh held back at a debt near POSTPONE needs ticks counted at clock changes that the device does not owe, and the all-bank fallback's margin of four intervals is then not assured. No bench has shown such a case. |
| Remaining proofs | The customer's proof that every scheduler entry issues within the starvation bound is met only in part. The bound of the scheduler description (section Urgency and starvation bound) is finite at every set point of the test configuration, now with the commands and WR holds of drift tracking counted, but it is computed by `dv/tb/pdm_tb/bound.py` (and independently by `dv/tb/pdm_tb/starve.py`), and several of its terms are read from the RTL's pipeline rather than proven. `make formal` proves, unbounded at small sizes: urgency and age order, blockers older, the head lemmas and hand-over, the head step (a head whose permit is up has its command accepted within 12 counted cycles, at uniform spacing 5 and no derating), the timing permit contract of `pdm_timing` with the MPC commands of DQ training, the forced refresh count of a rank within its ticks plus POSTPONE - URGENT + 1, the refresh yield to a waiting head, the debt limit (debt within POSTPONE while traffic runs, one rank, no quiesce), the all-bank ACT hold step (a forced REFAB within 2 T_close + T_permit + 5 cycles of the hold or the last one), the engine's share of an ACT hold step in both modes (at most 3 owed cycles), the MRR and ZQ counts of `V` without drift tracking, and that every ECC victim copy is owed by a sector write. The per-bank ACT hold step is bounded only (100 cycles, `refresh_hold_step`), because PDR and k-induction were left undecided. The hold proofs assume that the scheduler closes a held bank within T_close (2) counted cycles under the ACT hold, which is not proven on `pdm_sched`. They read the ACT hold as the compare of the present debt, which `refresh_level` proves equal to the engine's registered hold while URGENT is unchanged, so the cycle after a URGENT write is outside them. With a quiesce allowed at any debt below POSTPONE, the debt harness finds the debt one above POSTPONE after the channel is handed back at POSTPONE (PDR at TREFI 12 to 15, and `refresh_debt_quiesce` of `make formal`, a bounded run kept as a known issue that does not fail the target), so the debt limit is proven only between quiesces, and `a_debt_postpone_rank0` and `a_debt_postpone_rank1` could fire after a quiesce that ends at POSTPONE, which no bench has shown. Not proven: `R_f`, `R_c` and `U` at set-point timing, the catch-up after a quiesce, bursts of more than one REFAB and `P_ab`, the drift tracking terms of `V`, `W_u` and `X_d`, the completion terms M, F and Q, the scheduler half of the copy count P, the PHY accept, and the composition of the links (step 10). The tabled figures take one run per drift measurement. A rank now runs at most four times for each time it falls due, and with four runs the figures at the quarter rate with two ranks and tracking on are 499,584 cycles at SP0, 152,896 at SP1, 165,088 at SP2 and 410,304 at SP3, from both bound calculators (`dv/tb/pdm_tb/bound.py` and `dv/tb/pdm_tb/starve.py`, which the model tests of `make test` check against each other). The WR hold of both channels after a drift limit lasts until a timing load or a STALE clear by software and is not counted. The ECC unit's WR hold, raised while its sector-write queue is nearly full, is not counted either. It lasts at most two cycles more than the fill beats that write the bank of the queue's head during it (interface specification, Inline ECC), which `ecc_queue` proves and `a_wr_hold_length` checks in simulation. While an urgent write waits, the bus direction keeps further fill RDs back, so a run of fill beats ends within the read latency, but that argument is neither written into the bound nor proven. The head's mask of the other rank's column commands is proven by `sched_head`, but the step proof gives every rule one spacing, so a pass-over through tCCD below tRTRS is shown only in simulation (`head_rank_pass` of the scheduler unit bench, `starve_head_random_reads_sp0` of `make test`). A refresh fault that only slows the paydown is not caught by the refresh count proof. In simulation `a_starve_bound` checks the full figure of the running set point in the scheduler unit bench, whose refresh stand-in follows the specification but not the engine's pipeline, and the top-level cases `starve_row_misses_sp3_hot` and `starve_row_misses_sp0_hot` check every line's wait against the tabled figure, which now includes drift tracking although those cases run without it. The data of port read beats is proven only in bounded runs, 13 cycles in `make formal`, and two links of the ECC victim proof are checked only in simulation (`a_wr_pinned_before`, `a_wr_line_out_before`). |
| Unit layout | Under the present constraints pdm_scrub, pdm_arb, pdm_catrain, pdm_dqdrift, pdm_refresh, pdm_fsw, pdm_timing and pdm_dqtrain pass `make pnr` with the RTL of this landing. pdm_ecc passed with the earlier 16-line cache only. pdm_sched, pdm_dfi and pdm_ecc carry the 64-line cache's wider line index and were not laid out with it, and pdm_ecc fails timing in `make synth` (Timing of the whole design). pdm_port and pdm_regs, whose RTL is unchanged since their last layouts under the earlier constraints, were stopped in the first pass of their detail route to leave memory for the CI rehearsal, so they are not laid out under the present ones. The detail route of pdm_dfi needed more than 10.4 GB beside other runs in an earlier attempt, and that of pdm_regs reached 10.7 GB in its first pass, so each needs the machine to itself. The port delays are counted from one flop of the unit, so the skew between that flop and the neighbouring unit's flops is not modelled, and paths between units are timed for setup only before placement, in `make synth`. pdm_sched is laid out at 16 of its 32 entries and pdm_dfi at 8 of its 32 entries with 2 of its 8 merge lines. |
| Timing of the whole design | `make synth` at commit eee0031, the RTL of this landing, fails the 2.5 ns clock at the slow corner before placement: worst slack -202.4 ps, 142 failing endpoints, 98 of them in pdm_ecc and 44 in the pick stage of channel 0. The earlier run at 1735b45, with the 16-line ECC line cache, had +128.1 ps and none failing. In the 64-line cache the victim choice for the next cycle takes this cycle's fill beat, through the ECC data unit's line vectors, and the compare's new pins through both priority picks and the victim's tag, row and sector selects, so the path from the fill line register of the read return to the victim registers is 59 to 63 cells deep. The victim choice must take those inputs from registers, with this cycle's changes kept out by a short decode, and that change is not yet made. The pick stage, whose paths had +128.1 ps and moved by tens of picoseconds with changes far from them before, now has -55.4 ps in channel 0 and +41.5 ps in channel 1, and those paths were not traced. `make synth` times no wire load and an ideal clock, and hold and the fast corner are timed only in the unit layouts. The RAM macros have only a typical-corner Liberty view, which stands in at both corners of `make pnr`. |
| ECC line cache implementation | The cache proofs of `make formal` run at 16 of the 64 lines. With 64 lines and 32 scheduler entries a lookup always finds a victim, so in the whole design `ecc_room` falls only while a copy is pending, and the unit case `pins_and_room` runs the cache out of victims only by giving the stand-in scheduler more host lines than the scheduler has. pdm_ecc grew from about 11,000 to about 29,500 cells per channel in `make synth`. Its timing is a known issue (Timing of the whole design), and it has not been laid out with 64 lines. |
| Mixed-stream throughput | ECC-off figures of 77.9 % (streams that mix reads and writes in shared rows) and 77.1 % to 79.1 % (in-order masters on the set-up of `throughput_sp0_in_order`) have been reported on an earlier commit. `throughput_sp0_mixed_stream` and `throughput_sp0_in_order` of `make test`, written to those descriptions, reach 93.4 % and 93.5 %, and a second in-order master written from the description alone (`reported_stream_ecc_off`) reaches 93.8 %. That master gave 92.5 % to 94.6 % in runs outside the suite over three seeds, read latencies 10 and 30, AXI_ID_WIDTH 1 and separate AW and AR queues, and probes of other variants (banks alternated by line or by row, separate read and write pointers, 4 to 16 requests outstanding, WR_HIGH 24 with WR_LOW 8, one row per bank) all stayed above 92 %, so the traffic behind the lower figures is not known. The in-order cases raise tRTP, tWRPRE and tRFCpb of the reported set-up (3, 15 and 36) to the device model's minimums (5, 16 and 56). Runs with the reported values, which the device model flags, gave 93.6 % and 93.5 %. |
| ECC-on throughput of in-order streams | With ECC on, the in-order row streams meet the 68 % target at a PHY read latency of 10 cycles with little margin (`ecc_throughput_sp0_in_order` 70.0 %, `reported_stream_ecc_on` 70.1 %). They miss it at a read latency of 30, which lies inside the reported range of 10 to 30 (`reported_stream_ecc_on_latency30`, 67.6 %), and with separate AW and AR queues (`reported_stream_ecc_on_split`, 61.8 %). Both are pinned as known failures of `make test`. Fills and write-backs take 20 % of the data beats, because every ECC line of a sequential stream is filled once and written back once for its eight data lines, and the 64-line cache does not change that. The ECC lines of the stream of port P lie in one row of bank 2P XOR 4, another port's stream bank, so each ECC access closes that port's open row, and the ACTs per channel in the window rise from about 170 to about 1,000. A count of the scheduler's admission in a copy of the design with temporary probes (outside any make target, on the latency-30 and latency-10 runs) found the read credit low in about 13,000 of the 20,000 cycles of the window at both latencies, most often because the eight channel entries held on average 5.4 fills and write-backs, of which a read needs four free. A fill lived about 145 cycles and a write-back about 115. At latency 30 the fill data returns after a read batch has ended, so the bus turns more often (about 390 turns per channel against 190). A change that holds the host credits low for one cycle when only the line still to arrive keeps a read out raised the latency-30 figure to 67.5 % only and was not taken. In the split runs ECC beats take 27 % of the data beats against 20 % with one queue. The idle-cycle and ACT counts come from the PHY trace of the testbench. |
| ECC-on throughput at the given SP0 timing | The sequential-stream cases with the given SP0 timing miss the 68 % target with ECC on and are pinned as known failures of `make test`: 65.7 % at a read latency of 30 (`sequential_streams_ecc_on_latency30`) and 65.0 % with drawn latencies (`sequential_streams_ecc_on_drawn_latency`), against 90.4 % with ECC off (`sequential_streams_ecc_off_drawn_latency`). Their streams take rows 0 to 7 of bank 2P and then of bank 2P + 1, so two ports whose banks hold each other's ECC row stream through them at once for eight rows, and fills and write-backs take 20 % of the data beats with about 960 ACTs per channel in the window against about 410 with ECC off. With the streams taking row 0 of both banks and then row 1 of both (`+stream_order=rows`), the same cases gave 68.3 % and 67.8 % to 68.9 % with the 16-line cache in runs outside the suite, which were not repeated with the 64-line cache. Random lines of the open rows with the given timing reach 89.5 % with ECC on (`open_rows_random_columns_ecc_on`) against 89.8 % off, because their 32 ECC lines per channel stay in the 64-line cache. |
| ECC-on throughput margin | The ECC-on figures of the sequential streams are set by the fills and write-backs of their ECC lines and by the rows that those accesses close in other ports' banks (previous rows). The channel pool of eight entries that fills, write-backs and scrubs share is where reads wait, so a larger pool or ECC accesses grouped by their ECC row is where the next gain lies. Neither is built. |
| Read latency | R sends no beat of a line before all four have returned, so an uncorrectable error can answer SLVERR on the whole line. This adds three cycles per line read with ECC on or off (port unit bench), and decoding adds one more cycle with ECC on. |
| Port read bursts | A port holds eight read bursts, which limits its read bandwidth when the PHY read latency is long. |
| Urgent refresh bound | The scheduler unit bench (`urgent_refresh_bound`) checks the bound of the Refresh section of the interface specification against a testbench model of the refresh engine, with no refresh of the other rank and outside the all-bank fallback, so the N term and the fallback part of term A are argued from the pipeline, not measured. At the top, `urgent_refpb_row_misses_sp0` programs URGENT at 8, because a row-miss stream at SP0 holds the debt near 16 and never reaches the reset URGENT of 48. The bound leaves out a forced refresh that waits on the burst credit, which at an all-bank set point follows a REF_CFG write that lowers URGENT well below the debt or a hold-off. The refresh checker exempts that wait from `a_hold_engine_step` and limits it to the steps the credit needs (`a_burst_credit_wait`, at most two for a REFAB while the credit is consulted), but it reads the weight still in the pick from the engine, and only `a_burst_credit_drain` checks that weight. The paydown after a REF_CFG.POSTPONE write below a rank's debt, which the interface specification describes with the all-bank fallback, is made only by the refresh unit case `test_postpone_below_debt`, not by a top-level case. |
| ECC mode change cases | The top-level cases count the completion bound from the first of two consecutive ECC_BUSY cycles that look idle at the top's ports (no AW or AR outstanding, no PHY command, no RD, WR or MRR awaiting its beats or response). Work held inside a channel (a scrub, a refresh, ZQ or MR4 command about to issue, a flush being started) is not visible there, so the bench's pair can start earlier than the specified one, which makes the check stricter. |
| MR4 and ZQ rank turns | The bound refresh assertions `a_mrr_turn` and `a_zqstart_turn` check that both ranks are served in turn. The cover points of a contested turn are hit in the refresh unit bench only, not by the top-level cases. |
| Switch stress with trained set points | `stress_switch_long` at commit 38092a0 had 14 switches with more than 64 blackout edges outside tFC, up to 675, each leaving SP1, SP2 or SP3 (all-bank set points), from two causes that are now mended. After FSP-OP, the WRs held for the first drift measurement at the new set point left the bus in the read direction when only writes were queued, so no row was opened for them until the measurement ended. A held WR that misses its row now turns the bus to writes when no read can move (`wr_hold_opens_rows` of the scheduler bench). Before FSP-OP, a switch requested while the WR hold of the previous switch was still up had its slot writes, paydown and drain inside the blackout. A switch now waits before its slot write until that hold has ended (interface specification, Switch sequence, and `test_dq_switch_waits_for_measurement` of the sequencer bench). With the RTL of this landing the case passed all 200 switches with at most 54 edges outside tFC (`make stress`). The scheduler proofs of `make formal` drive `dfi_wr_hold` of each rank from a free input, and `sched_head_reach` reaches a held WR that turns the bus, has its ACT accepted during the hold and its WR after it. No proof bounds how long a lane hold lasts. In simulation the DFI checker limits the hold of an update window to WL + 6 cycles (`a_upd_hold_length`) and allows a lane hold only while one of its named sources is up (`a_hold_named_source`), so a drift limit hold ends at the next timing load or STALE clear. The drift checker allows at most four runs of a rank while it is held after a switch and none after its first run stopped on time (`a_hold_runs_bounded`, `a_hold_ends_on_time`). That hold has no cycle bound, because the specification bounds neither how late a stop can be nor when an MRR is answered. A measurement that outlasts the MRW time-out aborts the waiting switch in step 1. With the DQ model on, the device model's slot rule does not check VREF_DQ, so the stress run cannot catch a wrong VREF_DQ in a slot write by that rule. |
| DQ training at the top level | The top-level cases that train DQ run in `make stress`, outside CI, because each simulates milliseconds (`DQ_TRAINING_CASES` of `dv/tb/test_top.py`), except `dqtrain_retrain_fails_twice`, which runs in `make test` and passed in the rehearsal. In `make stress` at commit 0fac5db, whose RTL differs from this landing's in the sequencer's retraining rules and the 64-line ECC line cache, run at three workers beside three layouts and the CI rehearsal, `dqtrain_reset_mid_training` (2.43 ms of simulated time), `dqtrain_fails_at_top_only` (3.40 ms), `dqtrain_mr4_change_during_training` (2.53 ms), `dqtrain_leveling_hot_margin` (5.87 ms) and `dqtrain_switch_in_update_and_measurement` (3.41 ms) passed. `dqtrain_drift_switch_back`, `dqtrain_drift_tracking`, `dqtrain_drift_untracked`, `dqtrain_init_and_untrained_switch`, `dqtrain_ecc_on`, `dqtrain_accuracy_top`, `dqtrain_short_sweep_retrains` and `dqtrain_accuracy_top_run128` were still running or not yet started when that run was stopped, and no DQ training case of `make stress` was run on the RTL of this landing. All eleven DQ training cases passed at commit b2a05b7, whose RTL differs from this landing's in the registered ACT hold of the refresh engine and the leveling exit's wait for refresh, with all 16 lanes of every step within the accuracy target in both accuracy cases. The full-length drift cases have not finished in any run. Three faults had stopped them: the oscillator baseline at the end of a rank's training was stopped late at every run behind an all-bank REFAB burst and run again for ever (refresh is now pulled in before every baseline, and four late runs fail the step), a leveling session could not start a tap at the hot rate because the margin was checked after the settle (it is now checked before, with a pull-in for every session), and a trainer MPC accepted in the cycle of an urgent REFAB of the other rank took its slot, which the refresh checker's `a_hold_engine_step` caught (every command of a point now waits while refresh has a command waiting). The leveling exit MRW gives way to a waiting refresh only while the refresh margin is in, so an exit with the margin out can still take the slot of a refresh of the other rank. The leveling harness of `make formal` reaches such an exit, and the other rank's debt and engine share stay within their limits beside it only in bounded runs (56 and 32 cycles, `refresh_lev_debt` and `refresh_lev`). The wait at the exit is directed only by the unit bench case `test_refresh_at_leveling_exit` (`dv/unit/dqtrain`). A baseline that gives up after four late runs is exercised by the unit benches only. A REFPB of a rank may still be within tRFCpb when the rank enters leveling, which the device model allows. `a_lev_only_mrw` checks that only an MRW reaches a leveling rank, not that it is the exit MRW, which the device model checks. |
| Drift tracking | A run is the largest of RUN, four cycles and the tMRW of the last timing load, and a rank whose stop is late four times in a row keeps its correction until its next interval, so a WR hold after a switch ends within four runs of each rank, and a switch requested during it waits for its end before the slot write. Such a give-up raises no status bit or interrupt. A baseline of DQ training is bounded the same way and fails its step after the fourth late run, which only the unit benches exercise. After a drift limit every WR of both channels is held until the next timing load or a software write that clears STALE, and in steady traffic the sequencer starts no retraining by itself, so the writes stay queued until software answers the drift interrupt. The starvation bound leaves out the cycles of this hold for every entry, because an urgent held WR keeps the bus direction and its bank. The scheduler checker's `a_starve_bound` counts the same way, from the DFI checker's model of the hold, which also checks the lanes (`a_hold_named_source`, `a_hold_kept`). The hold rises with the limit pulse of either channel and lasts through the cycle of the next timing load, or through the first cycle in which the running set point's STALE bit reads 0 after it has read 1 during the hold. The WR hold after a switch and the update window hold stay counted. The case `dqgaps_limit_hold_past_starvation_bound` of `make test` holds every WR on a drift limit for 2.25 times the checker's limit of SCHED_STARVE + 32 x 960 cycles, with writes queued on every port, and then clears STALE. It passes, and with a count that takes in the cycles of the hold, `a_starve_bound` fires on channel 1 about 31,300 cycles into it. `tim_osc_ready` is checked in simulation (`a_osc_ready_exact`) and by no proof, because the formal harnesses leave it unconnected. |
| Retraining and drift limit rules | The interface specification (DQ training and drift tracking, sections Oscillator and drift tracking and Sequencing) gives the rules for a DQT_CTRL.RETRAIN write while DQT_EN is clear, a switch request during a retraining, a drift limit while a switch, a CA training or a retraining runs, and DQT_EN or DRIFT_EN cleared while a training or a measurement runs. The sequencer unit bench checks them in `test_fsw_dq_rules` (`dv/unit/fsw`), and the top-level cases `dqgaps_retrain_with_dqt_off`, `dqgaps_retrain_clearing_dqt_en` and `dqgaps_limit_after_switch_dqt_off` of `make test`, whose expectations come from the specification alone, check the refusal of a RETRAIN that leaves DQT_EN clear and the drift limit after a switch with DQT_EN clear. The drop of a drift-limit retraining by a switch request taken in the cycle in which it would start is checked by the unit bench only (`test_dq_drift_limit_request_same_cycle`). The release of the WR hold after a timing load when DRIFT_EN is cleared is checked at the sequencer's wait before step 1 (`test_dq_drift_en_clear_releases_wait`) and in the lanes (`dfi_drift_en_release` in `dv/unit/dfi`), and the lane case also checks that a load with DRIFT_EN clear holds no WR. The STALE bit that a drift limit of either channel sets for the set point of STATUS.CUR_SP during each sequencer activity, and its clear by software and by a passing retraining, are checked by `regs_dq_limit_stale` in `dv/unit/regs`. The `dqrules_*` cases of `make test` write DQT_EN together with RETRAIN and accept a retraining after a drift limit either inside or after FSW_BUSY. Every DQ training failure case closes a read lane, so the failure paths of the leveling, write-eye and baseline steps and the log of a first attempt are not exercised at the top level. |
| Register reads | STATUS, IRQ_STATUS and the scrub positions are sampled in the APB setup phase, so a read is one cycle old. The first STATUS read of a pause can show FSW_BUSY together with SCRUB_ON, and the first read of SCRUB_POS after EN rises shows the old position. |
| Scrubber checks the tests cannot make | The top-level walk case uses 14 row bits and two ranks and does not cover an END in the carve-out, a START after END, one rank or BANK_XOR, which only the scrubber's unit bench covers. The walk, pause and off cases keep host traffic off the scrubbed lines, so they tell scrubs from host commands by address. Scrub aging is tested in the arbiter and scheduler unit benches only. |
| Register checks the tests cannot make | FSW_ABORT_LOG is not checked after a fatal return. RO fields that show the state of other units are checked at their after-reset levels at the top and with driven inputs in the register unit bench. |
| Checks the tests cannot make | Reads of memory never written are undefined, so their data is not checked. On lines hit hard by every port the transaction model checks bytes, not line atomicity, until a quiet read settles the line. After a read of a line with stale check bytes the model does not widen the ECC counts it allows, so that case does not check the ECC log. The device model derates the spacing of each rank from that rank's own MR4 value, while `ref_derate` is one flag per channel, so for the cooler rank of a hot channel the model is looser than the controller's rule. It converts the point at which a new derating takes hold into time with the clock period of the MR4 read, so a clock change between the read and its response is not handled. |
