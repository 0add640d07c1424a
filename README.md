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
the performance figures. Layout has not been run yet (see the known issues).

| Feature | State |
|---|---|
| Four AXI4 ports: INCR, WRAP, FIXED, narrow, sparse strobes, per-ID order, reorder buffer | implemented |
| QoS arbitration with per-port minimum and aging | implemented |
| 32-entry reordering scheduler with hazard tracking, batching, starvation bound | implemented |
| Read-modify-write for partial writes | implemented |
| Per-bank refresh with an all-bank fallback, MR4 polling and derating, periodic ZQ | implemented |
| Register-triggered initialization into the boot set point | implemented |
| APB register map with reset values and access types in `sw/pdm_regs.h`, error logs (ECC counts, first and last error, poison, scrub, DECERR, training failures, switch aborts, fatal cause, refresh debt and its high-water mark), 14 interrupt sources with W1C status and enables, refused second initialization | implemented |
| Inline SECDED ECC over 64-bit words: carve-out, 16-line ECC line cache per channel, read-modify-write with poison, error counts and logs, ECC on and off with flush | implemented |
| Background scrubber per channel: programmed range and interval, lowest priority through the channel pool, corrected write-back only, pause during switches and training | implemented |
| Frequency switching between the four set points: FSP slot writes beside traffic, refresh paydown and hold-off, tFC timed in fixed-point ns, tagged PHY handshake, per-step time-outs, abort through the recovery set point, fatal state, status and interrupts | implemented |
| CA training per channel: command bus training of both ranks on the inactive FSP slot, coarse and fine sweep of CA delay and VREF(CA), sessions within the refresh margin, one retry, unusable set points, trained values restored by software, training before a switch to an untrained set point | implemented |

## Build and test

The test command is `make test`. The full per-landing check is `bash .ci/run`,
which installs the Python packages into `build/venv` and runs `make lint`,
`make test`, `make coverage`, `make mutants`, `make elab` and `make formal`.
Every model of `make test` is built with coverage counters, and `make
coverage` reads the data that it left. `make stress` runs 200 random frequency
switches under traffic with ECC on, outside CI because of its run time. `make
model` runs the Murphi models of the
channel ordering protocol, and `make synth` synthesizes the whole design with
the OpenROAD flow for ASAP7 and times it at the slow corner. Neither is part
of CI, because of their tools and run time.

## Layout

| Folder | Contents |
|---|---|
| `rtl/` | RTL, `pdm_top.f` (synthesis file list), `include/` (localparam files), `wrap/` (RAM, FIFO and reset wrappers), `sim/` (simulation models of the RAM macros, `macros.f`) |
| `dv/` | bound checkers, cocotb benches, PHY, LPDDR4X and transaction models, Murphi models |
| `doc/` | interface specification, scheduler, ordering models, verification plan, design review |
| `sw/` | C register header `pdm_regs.h` |
| `syn/` | Yosys structural check of the whole design, flow configuration, SDC and timing scripts of `make synth` |

## Measured results

The figures below were measured by `make test`, which prints them at its end.
The throughput cases run 20,000 cycles at 3200 MT/s of 64-byte bursts, two
writes to one read with page locality across the four ports. The ECC-off
cases count data beats on both channels. In the first the port streams use
banks of their own, and in the second BANK_XOR spreads them over every bank of
both ranks so that they collide in banks. The ECC-on case runs the traffic of
the first and counts only the beats of host lines, not those of ECC fills and
write-backs.

| Figure | Target | Measured |
|---|---|---|
| Data-bus efficiency at 3200 MT/s, ECC off | 80 % | 93.3 % |
| Data-bus efficiency at 3200 MT/s, ECC off, ports sharing banks | 80 % | 93.3 % |
| Data-bus efficiency at 3200 MT/s, ECC on, host beats only | 68 % | 78.3 % |
| Page-hit read efficiency at 3200 MT/s | none | 99.4 % |

The switch case `switch_every_pair` of `make test` walks all twelve ordered
pairs of set points twice under traffic on all four ports. The blackout is
counted on the PHY command ports from the last ACT, RD or WR before the FSP-OP
writes to the first one after them, and the edges of it that fall outside the
tFC interval after the last FSP-OP write must number at most 64 (the worst of
the two walks is given). The test set points run at 3200, 1600, 800 and
400 MT/s (SP0 to SP3) with tFC at 250 ns.

| Blackout edges outside tFC, from \ to | SP0 | SP1 | SP2 | SP3 |
|---|---|---|---|---|
| SP0 | | 38 | 39 | 35 |
| SP1 | 31 | | 30 | 29 |
| SP2 | 32 | 27 | | 27 |
| SP3 | 34 | 28 | 24 | |

In `switch_refresh_late_before_blackout` the blackout reached at most 37
edges outside tFC with at least 250 ns from the last REFPB to FSP-OP, and in
`switch_hot_long_ack_to_ready` the device model's refresh debt peaked at 40
against its limit of 64 per-bank intervals. Every refresh unit case, the
400 MT/s quarter-rate seeds included, keeps the debt within POSTPONE.

`make stress` requests 200 switches between random set points under random
traffic on all four ports with ECC on, with handshake faults, zero step
time-outs, MR4 changes, refused requests and trainings that pass or fail
injected at random, and the reference model checking every AXI response. Its
last run, at commit 75cc8d2, passed and gave the figures below, in 571 s of
wall time.

| Figure | Measured |
|---|---|
| Switches done / aborted | 120 / 75 |
| Trainings / sessions / trainings failed | 13 / 30 / 5 |
| Worst blackout edges outside tFC, any pair (limit 64) | 51 |
| AXI transactions checked | 5,050 |

With the scrubbers at interval 0, `scrub_under_traffic` of `make test` runs
the ECC-on throughput traffic at SP0 and measured 77.1 % host-beat efficiency
with 176 scrubs in 20,000 cycles, against the ECC-on target of 68 %.

CA training was measured by `make test` against the eye family of the
verification plan. The training engine's unit bench trains 200 random eyes
from fixed seeds, and at the top `training_accuracy_top` trains 12. The
training time is that of `training_every_pair` under traffic, with the
default sweep settings.

| Figure | Target | Measured |
|---|---|---|
| Trained delay within one tap of the eye centre, unit bench | 95 % | 100.0 % of 200 |
| Trained delay within one tap of the eye centre, top level | 95 % | 100.0 % of 12 |
| Training of SP0 (3200 MT/s), both ranks | none | 2 sessions, 19 to 22 us |
| Training of SP3 (400 MT/s), both ranks | none | 6 sessions, 140 to 141 us |

`make mutants` runs the release's 30 deliberate test bugs, one-line RTL faults
on lines drawn once with `shuf` from a fixed seed (section Mutant table of the
verification plan). Each is applied to its own copy of the tree and run
against its unit test, and every named test also runs once on an unmodified
copy. A drawn line deleted by a later fix is replaced once from the same file
and kind with `dv/mutants/draw.py --replace`, by the same `shuf` procedure.
The deliberate test bugs of the unit benches (`run_mutants.py` in `dv/unit/sched`,
`dv/unit/ecc`, `dv/unit/dfi` and `dv/unit/fsw`) are separate from this table
and are run by hand. The last run of `make mutants`, at commit e228d53, gave
the figures below.

| Figure | Target | Measured |
|---|---|---|
| Mutants killed by their named test | 30, at most two waived | 30 |
| Survived, proved, waived | no unproved, unwaived survivor | 0, 0, 0 |
| Wall time of `make mutants` | well under 10 min on 8 cores in CI | 1,428 s with `JOBS=2` on a shared 8-core machine (not measured in CI) |

`make coverage` merged the data of one `make test` run of this branch, on
the RTL of 8bb06c5, with the refresh unit bench and the directed coverage
cases of the refresh, scheduler, port, training and arbiter benches run again
afterwards on the final checkers. It found 294 data sets and left out 66
points under 7 listed exclusions. Line and branch points are those Verilator
places, merged over instances and benches. The targets are 90 % of each over
the whole design, and every cover point of the checkers must be hit. The
figures per unit are listed in the following table, all measured by `make
coverage`.

| Unit | Line points hit | Lines | Branch points hit | Branches |
|---|---|---|---|---|
| arb | 27 / 27 | 100.0 % | 52 / 52 | 100.0 % |
| catrain | 20 / 20 | 100.0 % | 61 / 62 | 98.4 % |
| dfi | 55 / 55 | 100.0 % | 156 / 156 | 100.0 % |
| ecc | 54 / 55 | 98.2 % | 106 / 106 | 100.0 % |
| fsw | 119 / 119 | 100.0 % | 259 / 260 | 99.6 % |
| port | 67 / 67 | 100.0 % | 124 / 124 | 100.0 % |
| refresh | 77 / 77 | 100.0 % | 103 / 103 | 100.0 % |
| regs | 67 / 67 | 100.0 % | 106 / 106 | 100.0 % |
| sched | 88 / 88 | 100.0 % | 130 / 130 | 100.0 % |
| scrub | 20 / 20 | 100.0 % | 15 / 16 | 93.8 % |
| timing | 21 / 21 | 100.0 % | 38 / 38 | 100.0 % |
| top | 15 / 15 | 100.0 % | 22 / 22 | 100.0 % |
| whole design (target 90 %) | 630 / 631 | 99.8 % | 1172 / 1175 | 99.7 % |


`make coverage` found all 33 cover points of the checkers hit. Four points
are left unhit. A CAT_CFG1.PATTERNS of zero (`pdm_catrain`) is not run,
because the training bench counts patterns modulo that number. The scrub
position fix for a walk left outside the usable rows (`pdm_scrub`) needs
ROW_BITS or the rank count changed while the scrubber runs, for which the
walk model has no rule. The older of two queued sector writes forwarding to
a read (`pdm_ecc_data`) and a switch that finds the acknowledge of the last
handshake still high at step 5 (`pdm_fsw`) have no directed case yet.

The suite of that run took 76 min with four jobs on a machine shared with
other work (load average near 30), 16 min for the model and unit benches and
60 min for the top-level cases. It was not run without coverage. Four
top-level cases run without coverage under the same load took 418 s against
657 s with it (1.57 times), and the refresh unit bench 453 s against 531 s
(1.17 times). The top build took 13 min with coverage and 9 min without.

The synthesis figures below were measured by `make synth` at commit 632b077,
at the slow corner (WC) with a 2.5 ns clock and 0.5 ns input and output
delays, before placement and with no wire load.

| Figure | Measured |
|---|---|
| Worst setup slack | +260.2 ps |
| Total negative slack | 0.0 ps |
| Failing endpoints | 0 |
| Cells, RAM macros included | 595,845 |
| `fakeregfile_128x64` macros | 4 |
| `fakeregfile_64x64` macros | 20 |

The worst slack of paths ending in each unit is listed in the following table.
Paired units give the smaller slack of the pair.

| Unit | Worst slack of paths ending there |
|---|---|
| pdm_port | +603.9 ps |
| pdm_arb | +903.0 ps |
| pdm_dfi | +1263.1 ps |
| pdm_ecc | +473.6 ps |
| pdm_sched, own logic | +1039.3 ps |
| pdm_sched_adm | +592.6 ps |
| pdm_age_matrix | +1085.3 ps |
| pdm_sched_pick | +260.2 ps |
| pdm_timing | +1012.7 ps |
| pdm_refresh | +755.3 ps |
| pdm_catrain | +1707.8 ps |
| pdm_regs | +1193.4 ps |
| pdm_fsw | +712.0 ps |
| pdm_chan, own logic | +1428.4 ps |
| pdm_top level, the scrubbers among it | +756.6 ps |

No endpoint fails. The twenty worst paths start at the rank 0 target flop of
the channel 0 refresh engine and end in the scheduler's pick register, 49
stages deep. Each channel registers its own copy of `fsw_tim_load`, and the
worst path from a copy (+928.6 ps) ends in a refresh tick counter of
channel 1. Every RAM behind the wrapper of 4,096 bits or more is a macro.

## Formal proofs

`make formal` runs the SymbiYosys proofs of `dv/formal` and fails if any of
them fails, is left undecided or passes its time-out of 280 s. Each proof has
a cover run beside it, which fails unless the harness reaches every one of
its cover statements. The results of `make formal` at commit 98da86c, with
two proofs in parallel on a shared machine, are listed in the following
table. The verification plan gives the sizes, the reasons they are
enough and the properties that are not proven yet.

| Property | Unit | Size | Depth | Engine | Result | Time | Make target |
|---|---|---|---|---|---|---|---|
| scheduler entries neither lost nor duplicated | `pdm_sched` | 10 entries (2 host, 8 channel) | unbounded (k 5) | smtbmc bitwuzla | pass | 58 s | `make formal` |
| scheduler harness reaches reuse and every release | `pdm_sched` | 10 entries (2 host, 8 channel) | cover, 12 cycles | smtbmc yices | pass | 40 s | `make formal` |
| ECC cache line pins, fill and victim owned once | `pdm_ecc_tags` | 16 lines (full size) | unbounded (k 3) | smtbmc yices | pass | 66 s | `make formal` |
| ECC tag harness reaches sharing, eviction and flush | `pdm_ecc_tags` | 16 lines (full size) | cover, 12 cycles | smtbmc yices | pass | 8 s | `make formal` |
| ECC victim copies done once, in order, with their line held | `pdm_ecc_data` | 2 copy slots (full size) | unbounded (k 4) | smtbmc yices | pass | 2 s | `make formal` |
| ECC copy harness reaches three copies in flight | `pdm_ecc_data` | 2 copy slots (full size) | cover, 24 cycles | smtbmc yices | pass | 2 s | `make formal` |
| read tracking FIFO neither loses nor duplicates a record | `pdm_dfi_rdret` | 16 records (full depth) | unbounded (k 3) | smtbmc yices | pass | 13 s | `make formal` |
| read tracking harness reaches a full and a wrapped FIFO | `pdm_dfi_rdret` | 16 records (full depth) | cover, 24 cycles | smtbmc yices | pass | 7 s | `make formal` |

## Known issues

| Item | Reason |
|---|---|
| Timing reload and ZQ calibration | A timing reload clears every spacing counter, so a ZQ calibration open at a reload would not be timed. The switch hold-off ends every calibration first, and the bound timing checker asserts it at every load. |
| Refresh pull-in bound | The pull-in escalation (section 5.3 of the interface specification) settles every rank within its stated bound only when held banks close within three per-bank intervals and no MRR or ZQ calibration is open on the rank. The refresh checker allows every bank to be held in any pull-in, because the escalation is internal. After a rate increase the cut of the tick count can lag the device by less than one tick. Between acknowledge and ready the count runs ahead of the device by what each edge falls short of the longest period, by design. |
| Switch checks the tests cannot make | Row streams held on one bank raise the refresh debt at a request to 40 (`switch_refresh_debt_high`), but not above URGENT, because refresh then takes priority over the stream, and the case reads the device model's debt and loads only rank 0. The DR-18 case requires a REFPB in the paydown of at least half its switches but cannot place one in the last possible cycle. For the READY time-out only the lower bound of the time-out window is checked. Each switch case runs one seed. |
| Switch time-outs and refresh | A step time-out or a fatal state longer than the refresh budget (POSTPONE plus eight per-bank intervals, at the running rate) lets the refresh debt pass its limit, because nothing is refreshed while traffic is stopped. The interface specification states the programming rule. |
| Remaining proofs, layout | Layout has not been run. The scheduler's starvation bound is argued in the scheduler description (section Urgency and starvation bound) and exercised in its unit bench, but not proven. Same-ID order in the port read path and the rule that no write reaches an ECC line while its victim copy is in the engine have no proof either. |
| Timing is pre-placement only | `make synth` times the netlist at the slow corner with no wire load and an ideal clock. Hold, the fast corner and layout have not been run, and the RAM macros have only a typical-corner Liberty view. |
| ECC-on throughput margin | A testbench probe run while the ECC credits were tuned showed channel-pool entries spending most of their life waiting on banks held open on host rows. The target is met, but this is where the next gain lies. |
| Read latency | R sends no beat of a line before all four have returned, so an uncorrectable error can answer SLVERR on the whole line. This adds three cycles per line read with ECC on or off (port unit bench), and decoding adds one more cycle with ECC on. |
| Port read bursts | A port holds eight read bursts, which limits its read bandwidth when the PHY read latency is long. |
| Urgent refresh bound | The scheduler unit bench (`urgent_refresh_bound`) checks the bound of the Refresh section of the interface specification against a testbench model of the refresh engine, with no refresh of the other rank and outside the all-bank fallback, so the N term and the fallback part of term A are argued from the pipeline, not measured. |
| MRR responses carry no source | Refresh is the only unit that issues MRR. |
| Register reads | STATUS, IRQ_STATUS and the scrub positions are sampled in the APB setup phase, so a read is one cycle old. The first STATUS read of a pause can show FSW_BUSY together with SCRUB_ON, and the first read of SCRUB_POS after EN rises shows the old position. |
| Scrubber checks the tests cannot make | The top-level walk case uses 14 row bits and two ranks and does not cover an END in the carve-out, a START after END, one rank or BANK_XOR, which only the scrubber's unit bench covers. The walk, pause and off cases keep host traffic off the scrubbed lines, so they tell scrubs from host commands by address. Scrub aging is tested in the arbiter and scheduler unit benches only. |
| Register checks the tests cannot make | FSW_ABORT_LOG is not checked after a fatal return. RO fields that show the state of other units are checked at their after-reset levels at the top and with driven inputs in the register unit bench. |
| Checks the tests cannot make | Reads of memory never written are undefined, so their data is not checked. On lines hit hard by every port the transaction model checks bytes, not line atomicity, until a quiet read settles the line. After a read of a line with stale check bytes the model does not widen the ECC counts it allows, so that case does not check the ECC log. |
