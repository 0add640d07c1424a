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
RTL, wired into `pdm_top` and tested at the top level by `make test`. Four
properties are proven by `make formal` (see Formal proofs). The sign-off runs
of coverage, the other proofs, the mutant table and layout have not been run
yet (see the known issues).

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
`make test`, `make elab` and `make formal`. `make stress` runs 200 random frequency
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

The synthesis figures below were measured by `make synth` at commit af0e14f,
at the slow corner (WC) with a 2.5 ns clock and 0.5 ns input and output
delays, before placement and with no wire load.

| Figure | Measured |
|---|---|
| Worst setup slack | -66.2 ps |
| Total negative slack | -264.5 ps |
| Failing endpoints | 8 |
| Cells, RAM macros included | 594,032 |
| `fakeregfile_128x64` macros | 4 |
| `fakeregfile_64x64` macros | 20 |

The worst slack of paths ending in each unit is listed in the following table.
Paired units give the smaller slack of the pair.

| Unit | Worst slack of paths ending there |
|---|---|
| pdm_port | +588.9 ps |
| pdm_arb | +869.5 ps |
| pdm_dfi | +355.5 ps |
| pdm_ecc | +456.0 ps |
| pdm_sched, own logic | +1141.7 ps |
| pdm_sched_adm | +622.3 ps |
| pdm_age_matrix | +1315.7 ps |
| pdm_sched_pick | +151.9 ps |
| pdm_timing | +394.9 ps |
| pdm_refresh | -66.2 ps |
| pdm_catrain | +1743.4 ps |
| pdm_regs | +1193.4 ps |
| pdm_fsw | +770.7 ps |
| pdm_top level, the scrubbers among it | +705.3 ps |

The eight failing paths start at the sequencer's `fsw_tim_load` flop and end
in the pull-in patience counters of the channel 1 refresh engine, through the
tick, the debt adder and the patience compare. `fsw_tim_load` reaches every
register copy, spacing counter and refresh counter of both channels, so it is
the largest data fanout of the design, and before placement it is one
unbuffered inverter with 379 loads (1.33 ns of the path). The patience counter
now counts each tick one cycle late on the registered debt, which takes both
the fanout and the adder off it. That change came after this run and has not
been synthesized. The twenty worst paths of the report all end in those
counters, so the slack of the next paths is not known from this run. An
earlier run at b27a69b, before the last pull-in change, had no failing
endpoint and +24.8 ps on its worst paths, from `fsw_tim_load` into the ZQ
interval counters. Every RAM
behind the wrapper of 4,096 bits or more is a macro.

## Formal proofs

`make formal` runs the SymbiYosys proofs of `dv/formal` and fails if any of
them fails, is left undecided or passes its time-out of 280 s. Every proof is
unbounded except the port read order, which is a bounded run of 12 cycles
from reset. Each proof has
a cover run beside it, which fails unless the harness reaches every one of
its cover statements. The results of `make formal` at commit a13c46e, with
two proofs in parallel on a shared machine, are listed in the following
table. The verification plan gives the sizes, the reasons they are
enough and the properties that are not proven yet.

| Property | Unit | Size | Depth | Engine | Result | Time | Make target |
|---|---|---|---|---|---|---|---|
| scheduler entries neither lost nor duplicated | `pdm_sched` | 10 entries (2 host, 8 channel) | unbounded (k 5) | smtbmc bitwuzla | pass | 39 s | `make formal` |
| scheduler harness reaches reuse and every release | `pdm_sched` | 10 entries (2 host, 8 channel) | cover, 12 cycles | smtbmc yices | pass | 32 s | `make formal` |
| ECC cache line pins, fill and victim owned once | `pdm_ecc_tags` | 16 lines (full size) | unbounded (k 3) | smtbmc yices | pass | 46 s | `make formal` |
| ECC tag harness reaches sharing, eviction and flush | `pdm_ecc_tags` | 16 lines (full size) | cover, 12 cycles | smtbmc yices | pass | 5 s | `make formal` |
| ECC victim copies done once, in order, with their line held | `pdm_ecc_data` | 2 copy slots (full size) | unbounded (k 4) | smtbmc yices | pass | 1 s | `make formal` |
| ECC copy harness reaches three copies in flight | `pdm_ecc_data` | 2 copy slots (full size) | cover, 24 cycles | smtbmc yices | pass | 1 s | `make formal` |
| read tracking FIFO neither loses nor duplicates a record | `pdm_dfi_rdret` | 16 records (full depth) | unbounded (k 3) | smtbmc yices | pass | 10 s | `make formal` |
| read tracking harness reaches a full and a wrapped FIFO | `pdm_dfi_rdret` | 16 records (full depth) | cover, 24 cycles | smtbmc yices | pass | 5 s | `make formal` |
| port read bursts of one ID leave in AR order | `pdm_port_rd` | 2 IDs, 32 ROB slots (full size) | bounded, 12 cycles | abc bmc3 | pass | 42 s | `make formal` |
| port read harness reaches overtaking across IDs | `pdm_port_rd` | 2 IDs, 32 ROB slots (full size) | cover, 13 cycles | smtbmc yices | pass | 58 s | `make formal` |

## Known issues

| Item | Reason |
|---|---|
| Timing reload and ZQ calibration | A timing reload clears every spacing counter, so a ZQ calibration open at a reload would not be timed. The switch hold-off ends every calibration first, and the bound timing checker asserts it at every load. |
| Refresh pull-in bound | The pull-in escalation (section 5.3 of the interface specification) settles every rank within its stated bound only when held banks close within three per-bank intervals and no MRR or ZQ calibration is open on the rank. The refresh checker allows every bank to be held in any pull-in, because the escalation is internal. After a rate increase the cut of the tick count can lag the device by less than one tick. Between acknowledge and ready the count runs ahead of the device by what each edge falls short of the longest period, by design. |
| Training margin | A session whose channel has already lost its margin when the CA pattern run starts ends without a point, so a MARGIN too large for the paydown stops progress. |
| Switch checks the tests cannot make | Row streams held on one bank raise the refresh debt at a request to 40 (`switch_refresh_debt_high`), but not above URGENT, because refresh then takes priority over the stream, and the case reads the device model's debt and loads only rank 0. The DR-18 case requires a REFPB in the paydown of at least half its switches but cannot place one in the last possible cycle. For the READY time-out only the lower bound of the time-out window is checked. Each switch case runs one seed. |
| Switch time-outs and refresh | A step time-out or a fatal state longer than the refresh budget (POSTPONE plus eight per-bank intervals, at the running rate) lets the refresh debt pass its limit, because nothing is refreshed while traffic is stopped. The interface specification states the programming rule. |
| Coverage, remaining proofs, mutant table, layout | Coverage, the mutant table and layout have not been run. The scheduler's starvation bound is argued in the scheduler description (section Urgency and starvation bound) and exercised in its unit bench, but not proven. Same-ID order in the port read path is proven only to a bounded depth, within which R carries only DECERR bursts, because the first beat of channel data reaches R one step later. The rule that no write reaches an ECC line while its victim copy is in the engine has no proof. The deliberate test bugs of the unit benches (`run_mutants.py` in `dv/unit/sched`, `dv/unit/ecc`, `dv/unit/dfi` and `dv/unit/fsw`, run by the shared runner `dv/mutants.py`) are run by hand and are not the release's 30-fault table. |
| Load fanout and refresh timing | `make synth` at af0e14f failed by 66.2 ps on eight paths from `fsw_tim_load` into the refresh engine's pull-in patience counters. The counters were retimed afterwards and the design was not synthesized again, so the slack of the release is not measured. The other paths from `fsw_tim_load` (+24.8 ps into the ZQ interval counters at b27a69b) rely on placement buffering of its 379 loads. A registered copy per channel would move the load by a cycle against the other sequencer outputs and has not been made. |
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
