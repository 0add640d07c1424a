================================
Porphyry-DMC Verification Plan
================================

.. sectnum::

Testbench
=========

The block is verified in cocotb on Verilator, with cocotbext-axi on the four
host ports and cocotbext-apb on the register port. Every build has the bound
SystemVerilog checkers of ``dv/checkers`` compiled in with ``--assert``, so a
protocol or invariant failure stops the simulation and fails the test. The
top is built with ``--x-assign unique --x-initial unique``, and the cases
marked random-init run with ``+verilator+rand+reset+2``. Every checker is
armed by the first reset through its own instance of ``pdm_check_arm``, so the
random state before it is never checked.

The testbench models sit behind the PHY ports. The PHY model packs each named
command into LPDDR4 CA frames, and the LPDDR4X model decodes them and checks
them against the device minimums at the running clock. The device model
checks every rule of the command spacing table, bank state, CKE and reset,
the initialization order, refresh rounds, debt and burst limits, MR4 rate and
derating, FSP slot contents, and ODT and VREF per rank. It also holds the
memory contents. The PHY model owns the clock and answers the frequency
handshake as each test plans it, and it answers raw CA patterns through the
CA eye of the set point being clocked. The device model rejects any command
other than MRW at the recovery set point while the operating slot does not
hold the set point being clocked, any command between the acknowledge and
the ready, and any command sent through a closed CA eye. A meter counts the
blackout edges outside tFC. The transaction model predicts every AXI response
from the ordering rules of the interface specification and is written without
reference to the RTL.

Test benches
============

The benches are listed in the following table. All of them run under
``make test``.

.. table:: Test benches

   ================================  ============================================================
   Bench                             Scope
   ================================  ============================================================
   ``dv/tb/test_top.py``             top level: every host and register feature, review cases,
                                     throughput, reset under traffic, random initial state
   ``dv/tb/test_hunt.py``            top level: random traffic beside the main list, at one
                                     rank and 14 row bits, with BANK_XOR, one ID on shared
                                     lines, derating and scrubs at SP0, ECC errors and poison
                                     under random reads, a switch with narrow bursts,
                                     scheduler register corners, long bursts with W first and
                                     a derating rise under row misses, with the AXI response
                                     rules checked on B and R
   ``dv/tb/test_hunt_release.py``    top level: customer sequences beside the main list, WRAP
                                     and FIXED bursts of every size with sparse strobes, 4 KB
                                     edges, masked interrupts, timing writes to the running set
                                     point, a switch during an ECC mode change, derating swings
                                     and idle bursts, reset in an ECC mode change, and a second
                                     initialization with requests queued and with rows open
   ``dv/unit/port``                  one host port against a channel model, every burst form,
                                     the line accesses of WRAP bursts from every start, DECERR,
                                     out-of-order return, R and W rate
   ``dv/unit/sched``                 scheduler and timing engine against an independent spacing
                                     model, hazard order, starvation bound, column rate, scrub
                                     admission, credits, frees, races, the aged-scrub hold,
                                     steals in the slot of a held head command and the write
                                     hold of each rank
   ``dv/unit/refresh``               refresh engine: debt, rounds, urgency, pull-in and its
                                     escalation under traffic at every set point and the hot
                                     rate, a pull-in held at its limit, the count across a
                                     clock change against elapsed
                                     time, MR4, ZQ, the quarter rate at every set point against
                                     a bank-state stand-in, all-bank bursts at SP3, all-bank
                                     pull-ins at RATE_4X against their bound, the burst
                                     limit over the paydowns around a short session, the yield
                                     to a scheduler head on random head waits, and write
                                     leveling sessions of a trainer stand-in
   ``dv/unit/regs``                  every register's reset value, masks, strobes, PSLVERR,
                                     interrupts, logs and their saturation, set-point views, the
                                     refused INIT_START, the DQ result commit, views, STALE
                                     events, failure log and drift status, and the C header
                                     against the register tables
   ``dv/unit/arb``                   arbiter QoS order, aging bound and write beat window, scrub
                                     grants and their aging
   ``dv/unit/scrub``                 scrub walk against its own walk model: ROW_BITS, carve-out
                                     skip, START and END, passes, interval and pause
   ``dv/unit/ecc``                   ECC line cache against a cycle model: hit, miss, fill, wait,
                                     victims, pins, room, sector-write queue and WR hold, copies,
                                     flush, and the ECC mode sequence with its bound checker
   ``dv/unit/dfi``                   DFI ECC datapath against an independent model of the code:
                                     encode, decode, poison, merged check bytes, fill and copy
                                     beats, scrub merges, writes and reports, and the DQ
                                     paths: WR_FIFO lines against the bench's FIFO pattern,
                                     trainer reads, MRR sources, the tracker source ahead of
                                     the scheduler, lane delays, update windows and the
                                     first-measurement hold
   ``dv/unit/dqdrift``               drift tracker against its own measurement model: interval
                                     and command order, the correction formula on random
                                     counts, baselines and TPC, clamps, LIMIT, measured flags,
                                     dropped measurements, trainer requests, permits under
                                     contention, reset under a measurement, late stops that
                                     are never read, the late-run bound of periodic runs and
                                     of baselines, overlapping runs of both ranks under row
                                     traffic, the tMRW of the last load under a TIM3 write
   ``dv/unit/catrain``               CA training engine against the reference sweep: eyes, ties,
                                     margin stops, retries and the first-attempt pulse, settle
                                     times, reset (section 4)
   ``dv/unit/dqtrain``               DQ training engine against the expected results of the DQ
                                     eye models: leveling, read and write eyes, command rules,
                                     sessions, retries, baselines given up, run drops, reset
                                     (section 6)
   ``dv/unit/fsw``                   sequencer with stand-in channels and engines: switch steps,
                                     time-outs, aborts, sessions, the per-channel VREF write, the
                                     failure log and session ends on either channel's margin,
                                     and DQ training against stand-in trainers: after a switch,
                                     at initialization, by RETRAIN and after a drift limit, its
                                     failures and the trained VREF(DQ) of each channel in the
                                     slot writes of switches, CA training sessions and
                                     initialization
   ``dv/tb/model_tests``             the device, PHY and transaction models on their own, the CA
                                     eye family, the reference sweep, CA bus training in the
                                     device model and the raw CA path of the PHY model, the DQ
                                     eye, edge and drift models with their expected results,
                                     the DQ commands, leveling and lane eyes of the device and
                                     PHY models, and the training steps driven through them
   ================================  ============================================================

The rank turn of MR4 reads and ZQ calibrations is checked by the refresh
bench's model and by the bound refresh checker on every bench
(``a_mrr_turn`` and ``a_zqstart_turn``). Both ranks fall due in the same
cycle and a due command stays owed until it is sent, so with two ranks the
turn rule leaves one order: rank 0 first after reset, then the ranks
alternate. The check applies while TWO_RANKS has been set since reset. A copy
of the refresh engine that always serves rank 0 first when both ranks are
owed fails ``cover_zero_mr4_interval`` on ``a_mrr_turn``, and the same fault
in the ZQ turn fails ``cover_zero_zq_interval`` on ``a_zqstart_turn``. These
copies are test bugs outside the mutant table.

Top-level cases
===============

The top-level cases and the features they cover are listed in the following
table. Unless noted, a case boots at SP3 (400 MT/s) with two ranks and 16 row
bits.

.. table:: Top-level cases

   ==========================================  ==================================================
   Case                                        Covers
   ==========================================  ==================================================
   smoke_all_ports, smoke_axi_master           initialization, a write and a read on every port
   regs_reset_values, regs_pslverr_unmapped,   register reset values, read and write masks,
   regs_read_write_and_strobes,                strobes, PSLVERR and the interrupt pin
   regs_init_interrupt
   bursts_incr_every_size_and_length,          INCR at every size and length 1 to 256, WRAP,
   bursts_wrap_and_fixed,                      FIXED, sparse and zero strobes, W before AW,
   bursts_sparse_and_zero_strobes,             exclusive access answered OKAY
   bursts_w_before_aw, bursts_exclusive_okay
   ordering_ids_across_channels,               per-ID order over both channels, the same lines
   ordering_same_lines_all_ports,              from every port, partial writes against full
   ordering_rmw_against_full_writes            writes with more partial writes than merge lines
   random_mixed, random_backpressure,          random traffic, with backpressure on every AXI
   random_heavy_backpressure                   channel
   decerr_above_size                           DECERR with 14 row bits and one rank, and the log
   refresh_mr4_under_traffic,                  refresh and MR4 under traffic, rate and derate
   refresh_one_hot_rank                        changes, one hot rank setting its channel
   reset_under_traffic                         reset in mid-traffic, re-initialization
   review_dr1_read_and_write_after_wr_issue    DR-1, a read and a write at every cycle offset
                                               around a WR issue
   review_dr2_back_to_back_same_line           DR-2, same-line admissions while the blocker
                                               issues
   review_dr5_timing_under_refresh_and_mr4     DR-5, SP0 traffic with refresh and MR4 polling
   review_dr6_page_hit_reads                   DR-6, page-hit reads at SP0
   throughput_sp0                              the throughput target at SP0 (3200 MT/s)
   throughput_sp0_bank_collisions              the throughput target with the port streams
                                               sharing banks under BANK_XOR
   throughput_sp0_tracking,                    the ECC-off and ECC-on throughput targets at SP0
   ecc_throughput_sp0_tracking                 with drift tracking on at its default interval
   rdret_latency_at_limit                      read tracking FIFO full at the PHY read latency
                                               limit
   rdret_latency_past_limit                    one cycle past the limit, expected to fail on
                                               the tracking FIFO overflow assertion
   ecc_off_carveout_is_memory                  with ECC off the carve-out is ordinary memory
   ecc_registers_reset                         ECC register reset values
   ecc_random_traffic,                         random ECC-on traffic, full and partial writes
   ecc_random_backpressure,                    and reads within and across ECC lines, with
   ecc_random_bank_xor_rows15                  backpressure, BANK_XOR and 15 row bits
   ecc_reset_under_traffic                     reset under ECC-on traffic
   ecc_double_bit_error                        a double-bit error inside an ECC word: SLVERR on
                                               every beat of the line, poison kept by a partial
                                               write, repaired by a covering or full write
   ecc_single_bit_errors                       single-bit errors in data and check bytes
   ecc_carveout_decerr                         carve-out DECERR with ECC on
   ecc_review_dr3_full_write_and_fill          DR-3, a full write allocating without a fill
   ecc_review_dr4_merge_lines                  DR-4, more partial writes than merge lines
   ecc_review_dr7_fills_and_writes             DR-7, fills back to back with sector writes
   ecc_review_dr8_crossed_banks                DR-8, crossed-bank fills under a short
                                               starvation threshold
   ecc_review_dr13_fill_reuse                  DR-13, fill entries reused quickly
   ecc_review_dr15_flush_then_zero             DR-15, ECC off, zeroing, ECC on
   ecc_mode_change_queued                      ECC mode changes while requests are queued
   ecc_throughput_sp0                          the ECC-on throughput target at SP0
   ecc_mode_change_w_before_aw_on,             W beats of a burst on every port ahead of the
   ecc_mode_change_w_before_aw_off             ECC_CTRL.EN write and their AW presented from
                                               the next cycle, turning ECC on and off: no AW
                                               accepted while STATUS shows ECC_BUSY, ECC_ON and
                                               ECC_BUSY within the completion bounds counted
                                               from the first of two idle cycles seen at the
                                               ports (after the last flush WR when turning ECC
                                               off), 1 to 16 write-backs per channel, every
                                               line read back in the new mode
   urgent_refpb_row_misses_sp0,                row-miss writes on every bank of rank 0 at SP0
   urgent_refpb_row_misses_sp3                 and SP3 at the hot, derated rate, so that the
                                               ACT stream holds refresh back until the debt
                                               reaches URGENT (8 at SP0, 48 at SP3, all-bank
                                               refresh there): at least one urgent wait, the
                                               delay from the debt, counted from the REFPB and
                                               REFAB commands on the PHY ports, reaching URGENT
                                               to the refresh within its bound, that count
                                               equal to the device model's before the streams
                                               start, the device debt within POSTPONE, and a
                                               sample of the lines read back
   starve_row_misses_sp3_hot,                  row-miss writes on every bank of both ranks from
   starve_row_misses_sp0_hot                   all four ports at SP3 and SP0 with both ranks
                                               hot: every line's wait from its AW to its WR
                                               within the starvation bound (section
                                               "Starvation bound")
   smoke_all_ports-randinit7,                  random initial state, Verilator seeds
   random_mixed-randinit7,                     7, 1 and 2
   random_mixed-randinit1,
   random_mixed-randinit2
   ==========================================  ==================================================

The two tracking throughput cases run the traffic and count the beats of
``throughput_sp0`` and ``ecc_throughput_sp0`` over the same 20,000 cycles,
with the DQ model on and every lane eye open. Software writes the DQ results
of SP0 before INIT_START, with a baseline 16 counts (one tap at the reset
RUN and TPC -1) below the device's count, so no DQ training runs and the
first measurement moves the write delay of every rank by one tap. DQT_EN
and DRIFT_EN are written as the window opens. In the runs the first
measurement of every rank followed within a few hundred cycles, so the
window holds one measurement and one update window per rank, which weighs
the tracking of a 32,768-cycle interval on 20,000 cycles. Every rank must be
measured in the window, and at its end each rank's write delay must be the
trained delay plus the correction of its last count.

The two ``ecc_mode_change_w_before_aw`` cases count the completion of an ECC
mode change from the first of two consecutive cycles of ECC_BUSY in which
every port and both channels are idle, as the interface specification does.
The testbench sees only the top's ports, so it takes a port as idle with no
AW or AR outstanding and a channel as idle in a cycle with no PHY command, no
RD awaiting a read beat, no WR awaiting a write beat and no MRR awaiting its
response. A STATUS read that shows a channel busy rules out the two cycles it
may stand for. Work held inside a channel before it reaches the PHY (a scrub,
a refresh, ZQ or MR4 command, the start of the flush) and read data merged
after its last beat are not seen, so the pair found can begin earlier than
the specified one, which makes the check stricter. The pair can also begin
later if a channel counts itself idle in the cycle of a command or beat on
the PHY port. In the runs of these cases the AW of every port was accepted
in exactly the cycle in which the bound from the pair found lets ECC_BUSY
clear.

Frequency switch
================

Switching testbench
-------------------

The PHY frequency model answers each request on the shared handshake and owns
the clock. A planned behaviour per request sets the acknowledge delay, the
delay from the acknowledge to the clock change and from the change to the
ready, and can leave out the acknowledge or the ready, give the ready only
after the request is withdrawn, or clock and tag another set point. The
device and PHY models take the new set point at every clock change. The
device model checks every command against the contents of the operating FSP
slot and the running clock, allows only MRW at the recovery set point while
the two disagree, rejects any command between the acknowledge and the ready,
and keeps the refresh debt in real time across clock changes.

A blackout meter watches both command streams and keeps one record per change
of the operating slot. It counts the ``clk`` edges from the cycle after the
last ACT, RD or WR before the FSP-OP writes to the first ACT, RD or WR after
them, and those of them that fall outside tFC after the last FSP-OP write.

Every switch case boots at SP3 unless noted, with the CA_DELAY fields of the
four set points all different, and runs random traffic or page-hit streams
on all four ports with ECC off and fixed seeds. The transaction model checks
every AXI response and the device model every command.

Checks of a switch
------------------

Each switch that must complete is checked as listed in the following table.

.. table:: Checks of a completed switch

   ========================================  ================================================
   Observed                                  Expected
   ========================================  ================================================
   FSW_STATUS and STATUS eight cycles        BUSY and FSW_BUSY high
   after the request
   FSW_STATUS at the outcome                 DONE and LAST_TARGET, no ABORTED, FATAL or
                                             REFUSED, slot fields and OP_SLOT as the slot
                                             record kept by the test
   STATUS.CUR_SP, clock of the PHY model     the target
   ``phyN_ca_delay0``, ``phyN_ca_delay1``    the target's CA_DELAY fields
   IRQ_STATUS                                FSW_DONE alone among the switch bits, cleared
                                             by W1C
   frequency requests                        one, for the target, acknowledged and ready
   MRWs of each rank of both channels        FSP_WR of the slot not operating, the six fields
                                             with the target's values in the order of the
                                             specification, then FSP_OP of that slot, all at
                                             the old clock
   commands after the last FSP-OP MRW        none until tFC has passed and the ready is given
   refresh before the first FSP-OP MRW       no REFPB within tRFCpb, REFAB within tRFCab or
                                             ZQLATCH within tZQLAT, no ZQ calibration open
   blackout meter                            one record with the old and new set point, at
                                             most 64 edges outside tFC
   ========================================  ================================================

An abort is checked for ABORTED, ABORT_STEP, ABORT_CAUSE and LAST_TARGET,
IRQ_STATUS.FSW_ABORT alone, STATUS.CUR_SP, the PHY clock and the CA delays of
the old set point, and the slot record. A slot cut short in step 1 must read
invalid, and a slot written in full reads as holding the target while the
operating slot stays the old one. An abort before FSP-OP must make no
frequency request and no FSP-OP write, and its slot MRWs must be a prefix of
the slot write. An abort after FSP-OP must write FSP_OP back to the old slot
on every rank at the recovery set point's clock (DR-16), send nothing but
FSP-OP MRWs from the first FSP-OP write until the old set point runs again,
and make the requests the specification lists for the case. After every
abort the traffic runs on, and the same switch is then made again and must
complete.

Switch cases
------------

The switch cases are listed in the following table.

.. table:: Switch cases

   ==========================================  ==================================================
   Case                                        Stimulus and checks
   ==========================================  ==================================================
   switch_every_pair                           a closed walk through all 12 ordered pairs, run
                                               twice under random traffic of six and then twelve
                                               requests per port, every check of a completed
                                               switch, the worst blackout figure of each pair
   switch_refresh_owed_writes_pending          URGENT 52 and POSTPONE 60, the MR4 hot code at
                                               SP2 and page-hit streams through every bank until
                                               a rank owes two refreshes, 48 full-line writes
                                               queued at the request to SP1 and read back
                                               afterwards, device debt at FSP-OP no more than the
                                               ticks since the rank's last REFPB above -8
   switch_mr4_derate_mid_switch                MR4 derate code set between the request and the
                                               resume of SP3 to SP0, the hot code set at the
                                               acknowledge of SP0 to SP1, then SP1 to SP0, with
                                               MR4_STATUS, IRQ_STATUS.MR4 and derated timing
                                               checked
   switch_mr4_derate_mid_switch_sp0            the same from SP0: SP0 to SP1 derated, SP1 to SP0
                                               hot, SP0 to SP2, so a rate read at SP1 is applied
                                               at SP0
   switch_abort_mrw                            tMRW of SP3 raised to 10 cycles and an MRW
                                               time-out of 1: abort in step 1 with the slot MRWs
                                               cut short, slot 1 invalid
   switch_abort_paydown                        tPBR2PBR of SP3 raised to 8 cycles, a rank owing a
                                               refresh, PAYDOWN time-out 0: abort in step 2
   switch_abort_ref_wait                       MRR responses held back by the testbench, REF_WAIT
                                               time-out 0: abort in step 3
   switch_abort_drain                          read-only traffic at a read latency of 50 cycles,
                                               an MR4 read answered 1.5 us after the paydown
                                               ends, so reads run through the refresh wait, a RD
                                               in flight past the time-out, DRAIN time-out 0:
                                               abort in step 4
   switch_abort_no_ack_from_sp0                SP0 to SP2 without an acknowledge: abort in step
                                               5, withdrawal inside the window of the ACK field,
                                               return through SP3 (DR-16)
   switch_abort_no_ready                       SP1 to SP0, clock changed without a ready: abort
                                               in step 6
   switch_abort_late_ready                     SP2 to SP1, change and ready 400 ns after the
                                               withdrawal (DR-11)
   switch_abort_wrong_tag                      SP0 to SP1 with SP2 clocked and tagged: abort in
                                               step 6 with ABORT_CAUSE 2
   switch_abort_no_ack_at_recovery             SP3 to SP1 without an acknowledge: FSP-OP written
                                               back at SP3 with no further request
   switch_abort_no_ready_at_recovery           SP3 to SP0, clock changed without a ready: SP3
                                               requested back and nothing more
   switch_fatal_return                         no acknowledge for the request or for the
                                               recovery request: FATAL with FATAL_STEP 1 and
                                               IRQ_STATUS.FSW_FATAL, the request withdrawn, no
                                               command and no read completed for 4 us, a later
                                               request refused, then reset, bring-up and a switch
   switch_reset_mid_switch                     reset during the slot MRWs, during the blackout
                                               before the acknowledge, and between the
                                               acknowledge and the ready, each followed by
                                               initialization and a switch
   switch_hot_long_ack_to_ready                DR-17, MR4 hot code, SP0 to SP2 with the clock
                                               changed at the acknowledge and the ready 5.5 us
                                               later, 40 us of heavy traffic, then SP2 to SP0
                                               with a 1 us gap, READY 6, device debt checked
                                               throughout
   switch_refresh_late_before_blackout         DR-18, all 12 pairs, each request placed at a
                                               different point after a REFPB, at least half of
                                               the switches refreshing in their paydown, the
                                               refresh rule and the blackout figure checked
   switch_refresh_debt_high                    REF_CFG URGENT 48 and POSTPONE 56, every port
                                               writing one open row of bank 5 of rank 0 so that
                                               refresh falls behind, requests at device debts
                                               of 16, 40, 24 and 40 (the streams held through
                                               the last two), every check of a completed
                                               switch, the device debt at FSP-OP and a REFPB in
                                               every paydown
   switch_refusals                             requests before initialization, for the running
                                               set point, for an unusable target and while busy,
                                               INIT_START while busy, the first switch completes
   regs_fsw_access, regs_fsw_after_init        FSW_CTRL fields and REQ, a refusal before
                                               initialization, FSW_STATUS read-only, the
                                               time-out fields, the slot fields after
                                               initialization, CA delay outputs loaded only at
                                               INIT_START
   ==========================================  ==================================================

The READY field of the DR-17 case is chosen against the refresh budget of the
blackout, POSTPONE plus eight per-bank intervals at the hot rate (7.8 us).
The time base counts the shorter period and refresh the longer one between
the acknowledge and the ready, so the budget is spent four times faster than
the time base runs when either of SP0 and SP2 is clocked in place of the
other. READY 6 covers both directions, and a field that does not was seen to
drive the debt past POSTPONE, which the refresh checker reports.

Limits of the switch cases
--------------------------

The following limits apply to the switch cases.

* Random and page-hit traffic do not raise the refresh debt far, because
  refresh runs ahead of its ticks even at a busy data bus. Row streams held
  on one bank raise it to 40 at the request, but not above URGENT, because
  refresh then takes priority over the stream. The case reads the device
  model's debt and loads only rank 0.
* The DR-18 case cannot place a REFPB at the pull-in floor edge on purpose. It
  spreads the requests over the per-bank interval and requires a REFPB in the
  paydown of at least half of the switches. In the high-debt case the last
  REFPB lands about one tRFCpb before the blackout.
* The MRR hold of the REF_WAIT abort wraps the PHY model's MRR response in the
  test, since the PHY model has no MRR delay of its own.
* ABORT_STEP windows are checked against the time-out field for ACK only. For
  READY only the lower bound is checked, because the time base runs slow
  while the slower clock runs.
* After an abort in steps 2 to 4 the written slot is expected to read valid
  with the target. The specification marks a slot invalid only while it is
  written in part.
* Every case runs one fixed seed.

Switch stress
-------------

The switch stress requests switches between random set points at random times
while random traffic runs on all four ports, with the reference model checking
every AXI response and the device model every command. About half of the
switches carry one injected fault: a missing acknowledge, a missing or late
ready, a ready tagged with the old set point, or a zero MRW, PAYDOWN, REF_WAIT
or DRAIN time-out. MR4 codes change at random times, and refused requests and
requests for the running set point are mixed in. With training, SP0 to SP2
each get an open bus, trainable random eyes or closed eyes, so that switches
train first, trainings fail and set points are refused, and software restores
or retrains set points now and then. Each outcome is checked for FSW_STATUS,
STATUS.CUR_SP, the PHY clock, the CA delays, IRQ_STATUS, the FSP slots against
the device, the MRWs and requests, the training results against the reference
sweep, and at most 64 blackout edges outside tFC when the handshake ends
within tFC. An abort is accepted only in the step of its injected fault, at
every refresh rate, and trainings start from every set point at every MR4
rate.

The long case also runs DQ training and drift tracking with the DQ model on.
SP3 boots from DQ results that software writes, with the model's baseline,
and DQT_EN and DRIFT_EN are set at INIT_DONE. SP0 to SP2 each get lane eyes
that the rule trains or closed lanes on every rank (weights 5 and 1), so the
first switch to each of them DQ-trains it, and closed lanes fail the read eye
twice. A changed set of CA eyes may also give a set point new DQ eyes and
clear its VALID bit, and a set point restored after a failure gets
trainable eyes. Every rank drifts at a random ramp of up to 64 taps per
million cycles, steered back once it has moved 5 taps, and the ramps are held
still over a DQ training so that the rule's results at the present delay are
the ones to expect. LIMIT is 100, so no drift limit is reached. After a DQ
training that passes, the switch must end DONE with every result register as
the rule gives it, leveling at the edge or one tap below it, the baseline
among the device's counts and the device's VREF(DQ) at the chosen code. A
training that fails must end ABORTED with ABORT_STEP 7 and ABORT_CAUSE 3,
USABLE cleared, DQT_FAIL_LOG naming the target, the read eye and the repeat,
the target and the recovery set point requested before the old one, and
FSP-OP written back at the recovery clock. After every switch DQT_FAIL must
be raised exactly when a DQ training failed, DRIFT never, and DQT_STATUS must
show the set points that software and the trainings made valid. The device
model checks every WR against the drifted write eye. Training switches are
left out of the blackout figures.

The long case passed its 200 switches (111 done, 83 aborted) with no
problem, five DQ trainings that passed and 3,691 transactions checked by the
reference model (``make stress``). Its worst blackout was 53 edges outside
tFC, from SP0 to SP1. No DQ training failed in that run, so the checks of a
failing DQ training did not run there. The stress cases are listed in the
following table.

.. table:: Stress cases

   =======================  ====  ===  ========  ===  ========  ==============================
   Case                     Seed  ECC  Training  DQ   Switches  Status
   =======================  ====  ===  ========  ===  ========  ==============================
   stress_switch_short      501   off  no        no   60        make test
   stress_switch_short_ecc  502   on   no        no   60        make test
   stress_train_short       502   on   yes       no   60        make test
   stress_switch_long       503   on   yes       yes  200       make stress
   =======================  ====  ===  ========  ===  ========  ==============================

CA training
===========

The training engine is verified in ``dv/unit/catrain`` against a reference
sweep that was written from the CA training section of the interface
specification alone. The bench drives ``pdm_catrain`` as the sequencer does
and models the raw CA path of the PHY. A sample returns the pattern unchanged
when its point passes for that pattern and with between one and six bits
inverted otherwise. Samples return in order after a programmable latency, with
optional jitter. Results, point order and pass decisions are taken from the
reference sweep and the eye model, never from the RTL.

Eye family
----------

Each eye is a sheared diamond over delay tap ``t`` (0 to 63) and VREF(CA) code
``v`` (0 to 127). A point is inside the eye when
``|t - tc(v)| <= H - |v - vc| * K / 16``, where
``tc(v) = tc + (v - vc) * D / 16``. The centre of the eye is ``(tc, vc)``,
and the trained delay is scored against ``tc``. The parameters are integers
drawn uniformly from the ranges in the following table.

.. table:: Eye parameters

   =========  ===============================================  =======================
   Parameter  Meaning                                          Range
   =========  ===============================================  =======================
   H          half width of the row at ``vc``, in taps         8 to 16
   K          taps of half width lost per 16 codes from vc     6 to 16
   D          shift of the row centre per 16 codes, in taps    -4 to 4
   tc         centre tap                                       H to 63 - H
   vc         centre code, with ``R = ceil(16 H / K)``         R to 124 - R
   seed       edge-noise seed                                  32 bits
   =========  ===============================================  =======================

These ranges keep the whole eye inside taps 0 to 63 and codes 0 to 124, the
default sweep of CAT_CFG0. The shear is always smaller than the slope, so the
widest row is the one at ``vc`` and is ``2 H + 1`` taps wide.

A point less than one tap inside the edge of its row fails each pattern with
probability 1/4. The outcome is a fixed function of the seed, the point and
the index of the pattern within the point, so a point answers the same at
every visit and the RTL and the reference sweep judge the same eye.

Three further shapes cover failures. A closed eye passes nowhere. A narrow eye
has ``H = (MIN_WIDTH - 2) >> 1``, ``K = H`` and no shear, and its centre lies
on a coarse tap, so the coarse pass finds it but the fine width stays below
MIN_WIDTH. A phased eye changes from one shape to another after a set number
of patterns, so the first attempt can fail and the second succeed, or the eye
can close between the coarse and the fine pass.

Port rules
----------

The bench checks the rules below on every cycle of every case. A pattern is
in flight from the cycle it is sent through the cycle its sample returns.

#. A pattern is sent only when ``fsw_cat_run`` was high in the cycle before,
   never after ``cat_session_end`` has risen in that session, with
   ``cat_delay_valid`` high and ``phy_ca_rank`` equal to ``fsw_cat_rank``.
#. Every point sends exactly PATTERNS patterns in consecutive cycles at one
   tap and code. The points follow the order of the specification, codes
   upwards and taps upwards within a code, then the fine pass.
#. After a change of ``cat_delay`` or ``phy_ca_vref``, the next pattern is
   preceded by at least DELAY_SETTLE or VREF_SETTLE cycles, counted from the
   cycle the new value appears and skipping cycles with a pattern in flight.
#. The first pattern of a session comes at least the longer of VREF_SETTLE and
   DELAY_SETTLE cycles after the cycle in which run rises.
#. A point starts only if ``ref_margin_ok`` was high in some cycle from the
   last pattern of the point before, or from the rise of run, up to the cycle
   before its own first pattern. Once the margin has stayed low for the settle,
   pattern and return time of one point plus 16 cycles, the session must have
   ended.
#. ``cat_session_end`` rises with no pattern in flight and at a point boundary,
   and only when the training has ended or the margin was low since the last
   point was started. It stays high while run is high and is low from the
   cycle after run falls.
#. ``cat_rank_done`` is low in the cycle after a start and falls at no other
   time, and the results do not change while it is high.
#. In reset, ``phy_ca_valid``, ``cat_session_end``, ``cat_rank_done`` and
   ``cat_delay_valid`` are low.

A separate case checks that ``cat_delay_valid`` is low from the cycle after
run falls, because the CA delays must have returned to the old set point
before CBT is exited.

Cases
-----

The cases of the bench are listed in the following table.

.. table:: CA training cases

   ========================================  ===================================================
   Case                                      Covers
   ========================================  ===================================================
   test_exact_random_eyes                    30 trainings at random CAT_CFG0 and CAT_CFG1 values
                                             with noise-free eyes, latencies 1 to 5 and jitter
   test_tie_rules                            equal windows within a code, between codes, in the
                                             run of codes and in the fine pass, a run at tap 63
   test_random_tables                        24 speckled pass tables with many runs and ties
   test_accuracy                             the accuracy figure below
   test_margin_stops                         trainings split into many sessions by the margin,
                                             margin dips, sessions that begin with the margin
                                             out, a retry and a closed eye across sessions, the
                                             same eyes without stops
   test_restart_clears_place                 a start after a stopped session, on either rank
   test_start_after_abort                    run dropped inside a point with its samples lost,
                                             as after a handshake time-out, then a new start
   test_closed_and_narrow                    closed, narrow and phased eyes, failed twice with
                                             two attempts of points, or passed on the retry
   test_settle_and_rate                      settle times from 0 to 200 cycles, PATTERNS 4 and
                                             15, latencies 1 to 20 with jitter
   test_reset_mid_sweep                      reset with patterns in flight in the coarse and fine
                                             passes, between sessions and after the result
   test_sweep_corners                        VREF_STEP 0, no code in range, a single code at 127,
                                             TAP_STEP 1 and 15, PATTERNS 1 and 15, a width of 63
   test_delay_released_between_sessions      ``cat_delay_valid`` low between sessions
   ========================================  ===================================================

Settings for which the specification gives no result are not tested. These
are TAP_STEP 0, PATTERNS 0 and MIN_WIDTH 0 with no passing fine tap.

Accuracy measurement
--------------------

The accuracy case trains 200 eyes of the family with edge noise, drawn from a
fixed seed, on both ranks in turn. CAT_CFG0 holds its reset value, so codes 0
to 124 are swept in steps of four, taps in steps of four and MIN_WIDTH is four,
and PATTERNS is four. The settle times and the sample latency are one cycle to
shorten the run, because the PHY model does not depend on them. An eye is a hit
when its training succeeds with a delay within one tap of ``tc``. The target is
95 % of the eyes. Every result and point sequence is also checked against the
reference sweep. The case records the figure as ``catrain_accuracy_percent``
with the other measured figures and fails below the target.

CA bus training in the device model
------------------------------------

At the top level the sweep runs against the device model rather than a bench
stand-in. Each device channel holds an eye for every set point and rank that a
case configures, taken from the family above, and a set point without an eye
has an open bus. CBTENTER and CBTEXIT are MR13 writes of the CBT bit, so the
device model tracks CBT per rank.

The PHY model answers ``phyN_ca_valid`` with ``phyN_ca_sample_valid`` for one
cycle, in pattern order. With a sample latency of ``L`` cycles (3 unless a
case sets it, with optional jitter) the sample is captured by the controller
at the ``L + 1``-th rising edge after the one that launched the pattern. The
tap of a pattern is ``phyN_ca_delayR`` of its rank in the launch cycle, its
code is ``phyN_ca_vref``, and its eye is that of the set point being clocked.
Patterns sent back to back at one tap and code are numbered within their point
from 0 to PATTERNS less one, which is the pattern index of the eye's edge
noise. A passing pattern comes back unchanged and a failing one with between
one and six bits inverted.

The device model adds the rules below to those of the command and slot checks.
A rule is reported under the name in the first column.

.. table:: CA bus training rules of the device model

   ============  ================================================================
   Rule          Error
   ============  ================================================================
   CBT           a command other than CBTEXIT to the rank in CBT while any rank
                 of the channel is in CBT, a CBTEXIT at another set point than
                 the CBTENTER, or a pattern to a rank that is not in CBT, which
                 is then not answered
   CBT delay     a CBTEXIT with a CA delay that differs from the one at CBTENTER
   CBT slot      a pattern at set point S while the FSP_WR slot of its rank does
                 not hold the six fields of S with the default VREF_CA of S
   tFC           a pattern less than tFC after the last frequency request
   clock change  a pattern between the acknowledge and the ready
   CA eye        a command through an operating slot that holds the clocked set
                 point, while the rank's CA delay and the slot's VREF(CA) lie
                 outside that set point's eye (DR-14)
   FSP           a command through a slot whose VREF_CA differs from the trained
                 code, once a case has declared the set point trained
   ============  ================================================================

The CA eye rule is not applied to a slot that holds another set point, because
the slot rule already covers that case and allows the recovery MRW at any eye.
It also starts only after ZQ calibration is latched, since initialization runs
on the device's reset VREF(CA). A closed eye at a set point therefore fails
every command sent there through its own slot. The trained code of a set
point is declared from the reference sweep, never read from the design.

Top-level training cases
------------------------

The training cases boot at SP3 with two ranks and run random traffic on all
four ports, checked by the transaction model, unless noted. Every result
register (CA_DELAY, CAT_VREF, CAT_WIDTH, CAT_FLAGS) is compared with the
reference sweep of the same eye, and the number of patterns per channel with
the reference's points. The command stream of each training is checked for
the slot write of the target before the first CBTENTER, no command at the
target's clock, matching CBTENTER and CBTEXIT counts on both channels and the
chosen VREF_CA after the last exit of a trained rank. The cases are listed in
the following table.

.. table:: Top-level training cases

   ======================================  ==================================================
   Case                                    Covers
   ======================================  ==================================================
   training_every_pair                     every ordered pair of set points once, each
                                           training followed by a switch to its target
                                           through the trained eye, codes 4 to 124 and taps
                                           in steps of 8
   training_hot_every_pair_from_sp3,       the same walk in two halves at the hottest MR4
   training_hot_every_pair_from_sp0        rate, the device model checking postponement,
                                           codes and taps in steps of 15 and two patterns a
                                           point, with traffic stopped for the requests made
                                           at SP3
   training_hot_from_sp3_under_traffic     a training of SP0 requested at SP3 and the
                                           hottest rate with traffic running
   training_hot_long_ack_to_ready          DR-17, SP0 trained from SP3 with traffic stopped,
                                           then SP3 from SP0 under traffic, at the hottest
                                           MR4 rate with the new clock started at every
                                           acknowledge and its ready 500 ns later, MARGIN set
                                           for each training to cover the return to the old
                                           clock, the device model checking postponement in
                                           real time and the highest device debt reported
   training_fails_at_top_set_point         DR-14, closed eyes at SP0 only: the switch that
                                           trains SP0 is refused with CAT_FAIL, FAILED set,
                                           USABLE cleared and no VREF(CA) write, a second
                                           request is refused at once, and the other set
                                           points still switch under traffic
   training_fail_log_at_margin_end         SP3 trained from an SP0 boot under traffic,
                                           channel 1 closed, codes 16 to 48 and taps in
                                           steps of 8, 72 trainings at MARGIN 4 to 27 and
                                           VREF_SETTLE 8 to 10, which move the session
                                           ends against the last point of the closed rank:
                                           every training adds a RETRY 0 and a RETRY 1
                                           entry naming channel 1 to CAT_FAIL_LOG, with
                                           CAT_FAIL, FAILED and USABLE cleared
   training_reset_mid_session              reset while a rank is in CBT at SP0, the
                                           re-initialization checked by the device model,
                                           then a whole training and a switch
   training_stopped_by_refresh_margin      MARGIN of 50, so sessions stop by the margin,
                                           at least one after a failing point, and the same
                                           results as a training at the reset margin
   training_first_switch_untrained_top     DR-9, a switch to untrained SP0 with NEEDS set
                                           trains it first, then writes the trained codes in
                                           switch step 1, and the next switch does not train
   training_accuracy_top                   three rounds of four eyes at SP0 with the reset
                                           sweep, trained delay within one tap of ``tc``
   training_switch_busy_in_first_read      FSW_STATUS.BUSY in the first read after a
                                           request, for plain switches and one that trains
   training_restored_vref_dq               SP0 trained from SP3 after software restores its
                                           DQ results with VALID and a VREF(DQ) code per
                                           channel and rank apart from MR_RANKn, so the
                                           session slot write must carry each channel's
                                           restored code
   training_margin_beyond_paydown          MARGIN of 100, beyond any paydown: the training
                                           ends within a cycle limit after nine sessions
                                           without a pattern, rank 0 failed on both
                                           channels, USABLE cleared, CAT_FAIL in
                                           IRQ_STATUS and on ``irq`` and the failure log,
                                           traffic checked after the failure, then a
                                           training at the reset margin
   ======================================  ==================================================

The eyes of a case are drawn from the family and kept only when the reference
sweep trains them with the case's sweep, so every switch to a trained set
point is expected to complete. Elsewhere a case allows FSW_STATUS.BUSY 16
cycles to rise after a request, because its first read is the subject of
``training_switch_busy_in_first_read``.

The training cases record, for every training, the sessions per rank, the
cycles and the time from START to the end of BUSY, and
``training_accuracy_top`` records ``training_top_accuracy_percent`` against
the target of 95 %.

DQ training and drift tracking
==============================

The DQ trainer and the drift tracker are verified against the eye, edge and
drift models of ``dv/tb/pdm_tb/dqeye.py``, which also hold an implementation
of the training rules written from the DQ training section of the interface
specification alone. The unit benches of ``pdm_dqtrain`` and ``pdm_dqdrift``
and the top-level cases use the same models, so both sides measure one
thing. Expected results and centres are taken from these models and never
from the RTL. A trained value is compared with the rule's exact result and
scored against the model's centre or edge.

Eye family
----------

Each lane of each rank has a read eye and a write eye at every set point. An
eye is a diamond over delay tap ``d`` (0 to 63) and VREF code ``v`` (0 to
127). The code is the PHY read VREF of the lane for the read eye and the
rank's VREF(DQ) for the write eye. A point passes when
``Hv * |d - dc| + Hd * |v - vc| <= Hd * Hv``. The centre of the eye is
``(dc, vc)``, and the trained delay is scored against ``dc``. The parameters
are integers drawn uniformly from the ranges in the following table.

.. table:: Lane eye parameters

   =========  ==============================================  =====================
   Parameter  Meaning                                         Range
   =========  ==============================================  =====================
   Hd         half width of the row at ``vc``, in taps        8 to 20
   Hv         half height of the column at ``dc``, in codes   16 to 40
   dc         centre tap                                      Hd + 2 to 61 - Hd
   vc         centre code                                     Hv + 4 to 123 - Hv
   =========  ==============================================  =====================

These ranges keep every eye two taps and four codes inside the default sweeps
of DQT_CFG1 and DQT_CFG2. The two write eyes of a rank have centre codes at
most 6 apart, because the rank has one VREF(DQ) code for both lanes. Every
row of a diamond is symmetric about ``dc``, so a fine pass at any code where
the row is at least MIN_WIDTH wide finds ``dc`` exactly. A write pair whose
shared code leaves one lane's row narrower than MIN_WIDTH fails the rule, and
a case keeps only pairs that the rule trains. A closed lane eye passes
nowhere. An eye closed to training answers RD and WR as its diamond does and
fails every RDDQ_CAL, WR_FIFO and RD_FIFO, so a retraining fails while the
trained values still serve traffic.

Leveling edge
-------------

Each lane of each rank has a leveling edge ``E`` (4 to 59) at every set point.
The CK level sampled at DQS delay ``d`` is 0 for ``d < E - 1`` and 1 for
``d >= E``. At ``d = E - 1`` it is a fair random bit, drawn again for every
sample. With the reset LEV_SAMPLES of 2, tap ``E - 1`` therefore reads high
once in four visits, so the result is ``E - 1`` or ``E`` and is always within
one tap of the edge. Edges up to 59 leave room for a LEV_RUN of up to 5.
Because the samples at ``E - 1`` are random, the exact expected result is
computed from the levels the PHY model returned. Pulses at one tap are grouped
in visits of LEV_SAMPLES, and the last attempt starts after the last fall of
the tap under test.

Expected results
----------------

The rule of each step is listed in the following table. Codes are
``MIN + k * STEP`` for ``k`` from 0 while the code is at most MAX, at most 32
of them, and coarse taps are ``0, TAP_STEP, ...`` up to 63, as in CA
training. Every tie goes to the lower tap or code.

.. table:: Expected results of DQ training

   =========  ================================================================
   Step       Rule
   =========  ================================================================
   leveling   first tap of the first run of LEV_RUN taps that read high, a tap
              reading high when each of its LEV_SAMPLES levels is 1
   read eye   per lane: the longest run of passing coarse taps at each code,
              the centre ``(s + e) >> 1`` of the widest run over all codes,
              the longest run of codes whose run holds that tap, the middle
              code of it, and at that code the middle ``(s + e) >> 1`` of the
              longest run of passing taps, failing below MIN_WIDTH
   write eye  per rank: each lane's centre tap as for the read eye, the
              longest run of codes at which both lanes hold their own centre,
              the middle code of it, and each lane's fine pass at that code
   =========  ================================================================

The middle code of a run is the swept code in its middle, the lower of the
two middle codes of an even run. Note that CA training takes
``(v0 + v1) >> 1`` instead, which for an even run with VREF_STEP above one is
half a step higher and is not a swept code. A unit shared by both engines
must therefore not take the CA form for DQ codes.

Drift model
-----------

Each rank has a DQS-to-DQ delay ``D`` in taps, 32 when the eyes are drawn,
which follows a ramp programmed by the case in taps per million controller
cycles, upwards or downwards. The write eye centre of every lane of the rank
moves with it to ``dc + round(D - 32)`` at every set point. An oscillator run
of ``R`` cycles, counted from OSC_START to OSC_STOP, counts
``floor(R * (64 - D) / 16)``, clamped to 16 bits, so the count falls by
``R / 16`` for each tap of delay. The TPC that makes the correction follow the
centre is ``-256 / R`` in sixteenths of a tap, which is -1 at the reset RUN
of 256 and is the reset value of TPC.

The correction is floored to whole taps and the count is a whole number,
while the centre is rounded to the nearest tap. With TPC -1 at RUN 256 the
write delay is therefore within one tap of the centre as long as the centre
moves less than 7/16 of a tap from a measurement to the write delay that it
sets. The fastest ramp is 4 taps per million cycles. It moves the centre by
0.13 tap in the default interval of 32768 cycles, about a third of that
budget, and by 26 taps over 200 intervals, more than the widest half width
of the family, so without tracking every eye of the family is left.

The count also grows with the run. An OSC_STOP that follows its OSC_START
later than RUN cycles adds ``(64 - D) / 16`` counts per cycle, an eighth of a
tap at the nominal delay, to the measurement. At the fastest ramp the budget
therefore holds while every OSC_STOP is at most two cycles late, and a stop
four cycles late at every measurement breaks it, as the model tests show
(``test_dqeye.py``, ``make test``). The tracker ends a measurement whose
stop is accepted late and never reads its count, so the drift cases take
only runs of exactly RUN cycles as measurements and for DRIFT_STATUS, and
they report the number of late stops and the latest one.

Targets
-------

The targets and the cases that measure them are listed in the following
table. The model tests check the same figures on the rule and on a tracker
that follows the specification's formula (``test_dqeye.py``, ``make test``).

.. table:: DQ training and tracking targets

   ==============================================  ==================================
   Target                                          Case
   ==============================================  ==================================
   leveling, read eye and write eye each within    ``dqtrain_accuracy_top``, which
   one tap of the model's edge or centre on at     records
   least 95 % of random eye shapes per lane        ``dqtrain_top_accuracy_percent``
                                                   per step and lane
   at the default interval and the fastest ramp,   ``dqtrain_drift_tracking`` (make
   over at least 200 measurements per rank, the    stress), with the short form
   write delay within one tap of the moving        ``dqtrain_drift_tracking_short``
   centre at every WR and no WR outside the eye    (make test)
   the same ramp with DRIFT_EN clear moves the     ``dqtrain_drift_untracked`` (make
   centre past the half width, and the device      stress), with the short form
   model reports writes outside the eye            ``dqtrain_drift_untracked_short``
                                                   (make test)
   80 % with ECC off and 68 % with ECC on at SP0   ``throughput_sp0_tracking`` and
   with tracking on at its default interval        ``ecc_throughput_sp0_tracking``
                                                   (make test)
   ==============================================  ==================================

Two hundred measurements at the default interval take 6.6 million cycles,
which is hours of run time at the top, so the two drift cases run at full
length in ``make stress`` only. Their short forms in ``make test`` make the
same checks on a centre that moves twice as far per measurement (0.26 tap
against 0.13). They measure every 512 cycles with a RUN of 128 (TPC -2)
under a ramp of 512 taps per million cycles, count 24 measurements per rank
and pass a LIMIT of 2. The tracked cases answer the drift interrupt as
software must, because every WR is held from the limit until STALE is
cleared. They check STALE, raise LIMIT to 127 and clear STALE. The
untracked short form runs until the centre of every rank has passed its
half width, about 20,000 cycles. The short forms start from DQ
results that software writes before INIT_START (the rule's results for the
drawn eyes and the model's count at the nominal delay as baseline), with
DQT_EN and DRIFT_EN set at INIT_DONE, and both channels of a rank share
their write eyes so that one MR_RANK VREF_DQ code fits them. The full forms
train the boot set point at initialization.

DQ support in the device and PHY models
---------------------------------------

The DQ model is off by default. Every lane setting then passes, the lane
ports are not read and ``phyN_wl_valid`` is not driven, so a top without
these ports still runs. ``TopEnv(dq=True)`` turns it on for both channels.

The PHY model packs MPC by name into the device's MPC operands (RD FIFO
0x41, RD DQ calibration 0x43, WR FIFO 0x47, oscillator start 0x4B and stop
0x4D), with CAS-2 after the three data operations. WR_LEV is MR2 OP[7],
RD_PAT_A is MR32, RD_PAT_B is MR15, and OSC_LO and OSC_HI are MR18 and MR19.
RDDQ_CAL returns the calibration pattern of RD_PAT_A and RD_PAT_B with the
read latency. The four beats of a WR_FIFO are checked against the FIFO
pattern of the seed on ``phyN_cmd_mrv`` and stored, and RD_FIFO returns the
line last stored. The lane ports are read when they change. A RD, RDDQ_CAL or
RD_FIFO issued at a point outside a lane's read eye returns that lane's
bytes with bits flipped in every byte. RD_FIFO returns through the read path,
so a write-eye point passes only while the read fields of the rank hold a
point inside the read eye, such as the trained one. A WR or WR_FIFO issued outside a
lane's write eye, at the rank's VREF(DQ) in the operating slot and the
drifted centre, stores the lane's bytes flipped, and a WR is also reported.
Each cycle of ``phyN_wl_pulse`` while one rank is in leveling returns the
levels of both lanes at their DQS delays six cycles later, one cycle of
``phyN_wl_valid`` per pulse, in order. The oscillator count is taken at
OSC_STOP from the run since OSC_START and the rank's delay at the stop.
While the DQ model is on, the slot rule does not compare VREF_DQ, because DQ
training sweeps it and the write eye checks it.

The device model adds the rules in the following table.

.. table:: DQ rules of the device and PHY models

   =============  ==============================================================
   Rule           Error
   =============  ==============================================================
   WR_LEV         a command other than the MRW that leaves leveling to a rank in
                  write leveling, or leveling entered with a bank of the rank
                  open
   MPC            RDDQ_CAL, WR_FIFO or RD_FIFO with a bank of the rank open,
                  spaced otherwise as a RD or a WR by the rules of the command
                  spacing table
   OSC            MRR of OSC_LO or OSC_HI without an OSC_STOP since the last
                  OSC_START, or OSC_STOP without OSC_START. OSC_START and
                  OSC_STOP are spaced by tMRW as MRWs are.
   DQ write eye   a WR outside the write eye of a lane
   PHY            WR_FIFO data that is not the pattern of its seed, a
                  leveling pulse while no rank or both ranks are in leveling,
                  or a change of a rank's write DQ delay between a WR or
                  WR_FIFO to it and the last beat of that burst
   =============  ==============================================================

Top-level DQ cases
------------------

The DQ cases run with the DQ model on, boot at SP3 with two ranks, train the
boot set point at initialization with DQT_EN set, and run random traffic on
all four ports checked by the transaction model, unless noted. DRIFT_EN is
set, TPC is programmed for RUN 256 and LIMIT is 100 unless noted. After
every training the result registers are compared with the rule and the
returned levels, the baseline with the device's last count of the rank, and
the lane ports with the result registers. After every switch the first WR to
each rank must follow a whole oscillator measurement at the new set point.
The cases are listed in the following table.

.. table:: Top-level DQ training cases

   ==========================================  ================================================
   Case                                        Covers
   ==========================================  ================================================
   dqtrain_init_and_untrained_switch           training at initialization, then a switch to
                                               untrained SP0 that trains at SP0 before traffic
                                               resumes
   dqtrain_fails_at_top_only                   closed eyes at SP0 only: the switch returns to
                                               SP3 by the abort path with DQT_FAIL and
                                               FSW_ABORT, ABORT_STEP 7 and ABORT_CAUSE 3,
                                               USABLE cleared, the failure log, the
                                               irq pin, traffic at SP3 afterwards, a second
                                               request refused and a switch to SP1 that trains
   dqtrain_reset_mid_training                  reset during the read-eye sweep at
                                               initialization, the state after reset and a
                                               whole training after a second INIT_START
   dqtrain_mr4_change_during_training          the devices turn hot during the training of
                                               SP0: no MR4 read from the first training command
                                               to the last, refresh at least at the quarter
                                               rate less POSTPONE and 16 in that span, and the
                                               hot rate read afterwards
   dqtrain_leveling_hot_margin                 a retraining of SP3 at the hot rate with long
                                               leveling taps and a MARGIN of 40, so leveling
                                               leaves for refresh and resumes, with the same
                                               rules
   dqtrain_switch_in_update_and_measurement    switches requested at an OSC_START and right
                                               after the OSC_HI read that moves a correction,
                                               under a ramp of 250 taps per million cycles and
                                               an interval of 2048 cycles
   dqtrain_drift_switch_back                   SP0 trained, 1.5 million cycles at SP3 under
                                               the fastest ramp, then a switch back to SP0
                                               under writes with no write outside the eye
   dqtrain_retrain_fails_twice                 RETRAIN of SP3 with eyes closed to training:
                                               results and VREF(DQ) restored, SP3 usable,
                                               valid and stale, DQT_FAIL on the irq pin, the
                                               lane ports, then every line of a fresh region
                                               read back
   dqtrain_ecc_on                              ECC on from before INIT_START through the boot
                                               training, a training switch and a retraining,
                                               with reads outside the eye during the sweeps and
                                               no ECC count or ECC interrupt
   dqtrain_accuracy_top                        one random set of eyes at every set point,
                                               trained at initialization and by switches, the
                                               accuracy target
   dqtrain_accuracy_top_run128                 the eyes and checks of dqtrain_accuracy_top
                                               with RUN 128 and TPC -2
   dqtrain_short_sweep_retrains                coarse sweeps of 9 codes by 8 taps on both
                                               eyes, training at initialization and six
                                               RETRAINs of SP3 under traffic, each ended within
                                               a budget of 200 cycles per sweep point for both
                                               ranks and one retry
   dqtrain_drift_tracking                      the tracking target, LIMIT 8 with DRIFT and
                                               STALE raised, DRIFT_STATUS against the device's
                                               last count, the model's baseline and the
                                               formula (make stress)
   dqtrain_drift_untracked                     the same ramp with DRIFT_EN clear and writes
                                               only, until the centre of every rank has moved
                                               past its half width (make stress)
   dqtrain_drift_tracking_short,               the two drift cases in their short form
   dqtrain_drift_untracked_short
   dqseq_zqlat_at_retrain_end                  boot at SP0 from restored results, ZQ
                                               calibration every 4 us, two RETRAINs under
                                               traffic with the short sweeps: no command of a
                                               rank within tZQLAT of its ZQLATCH, and at least
                                               one ZQLATCH between the last baseline read and
                                               the first traffic command
   dqseq_debt_failed_all_bank_target           a closed read lane of channel 0 rank 1 at the
                                               all-bank SP1, both trainings failed, a return
                                               through SP3 whose two PHY answers take 2 us on
                                               the 20 ns clock: REF_DEBT within POSTPONE at
                                               every poll, the abort fields and log, then
                                               traffic at SP0
   dqseq_init_after_init_fail                  the same lane closed at the initialization of
                                               SP0: INIT_FAIL and its log, REF_DEBT kept and
                                               no REFPB, REFAB, MRR or ZQ command for 20 us,
                                               then a second INIT_START with the lane open,
                                               its training results and traffic
   dqseq_init_after_init_fail_sp1              the same at the all-bank SP1
   ==========================================  ================================================

The DQ cases that train run in ``make stress`` (``DQ_TRAINING_CASES`` of
``dv/tb/test_top.py``), outside CI, because each simulates milliseconds of
DQ training, except ``dqtrain_retrain_fails_twice``, which runs in ``make
test``. The four ``dqseq`` cases also run in ``make test``, with the short
sweeps of ``dqtrain_short_sweep_retrains``. All four fail on the RTL of this
landing and are pinned in the case table, the first to the device model's
``tZQLAT`` message and the other three to ``a_debt_postpone``. The two full
drift cases run in ``make stress`` too. Refresh, MRR
and ZQ calibration are kept off a rank in write leveling. The switch to SP1
in ``dqtrain_fails_at_top_only`` follows the abort of the SP0 training, and
a switch that follows an abort trains its own target, which the sequencer
case ``test_dq_switch_after_abort`` of the sequencer unit bench checks.
STATUS.DQT_BUSY follows ``fsw_dqt_busy`` and the cycle after a RETRAIN
write, so it is low while a retraining stops traffic. The three RETRAIN
cases therefore wait until both channels have sent a DQ training command
before they time DQT_BUSY. Run alone on one model build,
``dqtrain_fails_at_top_only`` passed in 3.70 ms of simulated time and
``dqtrain_retrain_fails_twice`` in 3.49 ms. At commit 66065c8 the cases of
``make stress`` that train DQ were run together, and
``dqtrain_init_and_untrained_switch``, ``dqtrain_reset_mid_training``,
``dqtrain_fails_at_top_only``, ``dqtrain_mr4_change_during_training``,
``dqtrain_leveling_hot_margin``, ``dqtrain_switch_in_update_and_measurement``,
``dqtrain_ecc_on``, ``dqtrain_short_sweep_retrains`` and
``dqtrain_accuracy_top`` passed in 2.42 to 5.83 ms of simulated time, the
last with every step and lane within one tap on 16 of 16 lanes, and
``dqtrain_drift_switch_back`` passed in 32.51 ms. At
commit 2242a60 the oscillator baseline of one rank at the end of the boot
training was stopped late at every run behind an all-bank REFAB burst and
never read, so five of these cases did not end. At the reset sweeps a rank
has 1,152 eye points of 25 to 45 cycles each, and refresh at the quarter
rate takes 14 of every 49 cycles of the rank at SP3, so a training of both
ranks takes about 120,000 cycles (2.4 ms at SP3), and
``dqtrain_drift_switch_back`` should end after about 1.8 million cycles
(33 ms). ``dqtrain_accuracy_top_run128`` passed at commit 3f23695 in 4.70 ms
with every step and lane within one tap on 16 of 16 lanes.
Before the DQ fixes the cases stopped at ``a_init_cmd_kind`` (commit
c3bfaf6) and then at ``a_trfcab`` about 30 us after INIT_START (commits
98e61a2 and 47b8f91). The two short drift cases pass at 98e61a2 and
47b8f91. At c3bfaf6 the tracked short form failed, because OSC_STOP came up
to 62 cycles past RUN under traffic, the counts rose by up to 120, the
correction moved the write delay by 13 to 15 taps and WRs left the write
eye.

The switch during an update window cannot be aimed from the ports, because
the window request is inside the channel. The case requests the switch within
six cycles of the OSC_HI read, which is where a window follows a changed
correction. Derating during DQ training is not observed, because no ACT is
issued while the banks are held closed.

Trainer unit bench
------------------

The DQ trainer is verified in ``dv/unit/dqtrain``. The bench drives
``pdm_dqtrain`` as the sequencer does and plays the timing unit, the refresh
engine, the read path, the PHY and the device. The lane eyes, leveling edges,
data patterns and expected results are those of the models above, with the
eyes and edges of the family drawn per lane. A RDDQ_CAL line is the
calibration pattern of the last RD_PAT_A and RD_PAT_B writes, a WR_FIFO stores
the FIFO pattern of its seed and RD_FIFO returns what was stored, through the
read eye. The bytes of a lane are corrupted in every word when the lane's
settings in force at the command lie outside its eye. A leveling pulse
returns, per lane, the level of the edge model at the lane's DQS delay, which
is random one tap below the edge.

The expected result of each attempt is computed from the eyes and from the
leveling samples that the bench returned, and the results, failing step and
lane of every attempt are compared with it. The rules below are checked on
every cycle.

#. A command goes only to the rank under training, only while run is high,
   four or more cycles after the last accepted command of the channel, and
   only when the spacing of the bench's timing model allows it. The timing
   model's permits account for commands up to two cycles back.
#. While the rank is in leveling, nothing but the exit MRW is sent, and no
   pulse is sent outside leveling. Leveling is entered with the margin up,
   no tap starts after a cycle with the margin out, and the rank leaves
   leveling within one tap of the margin running out. Taps are swept
   upwards from 0 and a session resumes at its saved tap.
#. An MRW other than the leveling exit is not sent after a cycle with a
   refresh waiting, and a point does not start while a refresh has waited
   since the last point ended. The bench takes a waiting refresh only when
   the trainer has sent nothing for 15 cycles or more (16 by default), a gap
   that a point seldom leaves, and outside leveling no refresh may wait
   longer than the time of one point.
#. RD_PAT_A and RD_PAT_B carry the DQT_CFG3 values and VREF(DQ) codes lie
   between WR_VREF_MIN and WR_VREF_MAX. WR_FIFO and RD_FIFO alternate, and
   the last VREF(DQ) written is the chosen code.
#. Lane settings change only between points, the first command of a point
   waits the settle time of every setting it uses, and a leveling tap waits
   LEV_SETTLE after the entry and after its own change.
#. The results hold while ``dqt_rank_done`` is high, which falls only at a
   start, and in reset no command, pulse, request or done is seen.

The cases of the bench are listed in the following table.

.. table:: DQ training cases

   ==========================  ===========================================================
   Case                        Covers
   ==========================  ===========================================================
   test_accuracy               the accuracy figures below
   test_random_settings        12 trainings at random DQT_CFG0 to DQT_CFG3 values,
                               spacings, latencies and waiting refreshes
   test_closed_lanes           a lane without a leveling run, a read eye or a write eye,
                               on either lane, failed twice with step and lane
   test_retry_passes           a first attempt failed on each step and a repeat that
                               passes with the repeat's results
   test_leveling_sessions      leveling sessions cut by the margin and resumed
   test_run_drops              run dropped at random inside and between points
   test_reset_mid_training     reset at random cycles of a training from random initial
                               state, then a full training
   test_restart_mid_training   a start at random cycles of a training, without a reset,
                               on either rank, then a full training
   test_baseline_given_up      a baseline given up by the tracker in the first attempt
                               or in both, failed with the baseline step on lane 0
   ==========================  ===========================================================

The accuracy case trains 200 random eyes per lane from a fixed seed, both
ranks in turn, with the DQT_CFG0 to DQT_CFG2 reset values except a code step
of eight and settle times of one or two cycles. A lane is a hit for a step
when its result lies within one tap of the model's leveling edge or eye centre
delay, against the target of 95 % for each step and lane of the table above.
The case records the figures as ``dqtrain_leveling_accuracy_percent``,
``dqtrain_read_accuracy_percent`` and ``dqtrain_write_accuracy_percent`` with
the lane and fails below the target. Measured by the accuracy case of the
bench, which ``make test`` runs, every step and lane reached 98.5 %. The
misses are three trainings whose eyes the expected results also fail, one on
the fine write width of a lane whose centre code lies away from the common
code and two on the fine read width.

Scrubber, registers and interrupts
==================================

Scrubber cases
--------------

The scrubber cases run with ECC on at SP3. Each keeps its own walk model of
the scrub order (column, row, bank, rank, the carve-out skipped, START and END
wrapped), and the device model logs every RD and WR so that the scrubbed lines
and their order can be read back. Bit errors are injected in the device model
and the raw DRAM contents are read from it after the scrub. The cases are
listed in the following table.

.. table:: Scrubber cases

   ==========================  ======================================================
   Case                        Covers
   ==========================  ======================================================
   scrub_corrects_single_bit   single-bit errors in a data word and in a check byte
                               are written back corrected (raw DRAM read), counted in
                               SCRUB_COUNT and ECC_COUNT, logged with the SCRUB bit,
                               ECC_FIRST and IRQ ECC_CE
   scrub_leaves_double_bit     a double-bit error is logged as uncorrectable, its raw
                               data is unchanged and a host read still answers SLVERR
   scrub_host_write_race       full and partial host writes to lines being scrubbed at
                               interval 0, in both orders, keep the host's data
   scrub_dr4_merge_pressure    DR-4, more partial writes than merge lines on all four
                               ports with the scrubber at a short interval and a cycle
                               watchdog
   scrub_walk_and_passes       SCRUB_POS and the RD order follow the walk model with 14
                               row bits, no carve-out line is read, passes counted
   scrub_pauses_for_switch     no scrub is requested during a switch or a training, the
                               position is kept and the walk resumes
   scrub_off_and_ecc_off       EN cleared stops requests, ECC off stops the scrubber
                               and the mode change completes
   scrub_under_traffic         random traffic on four ports with scrubs at interval 0
                               and injected single-bit errors, the ECC-on throughput
                               target at SP0
   ==========================  ======================================================

Register and interrupt cases
----------------------------

The register cases parse ``sw/pdm_regs.h``, fail on any line they cannot parse,
and compare it with a table typed in from the register tables of the interface
specification. The interrupt cases raise each source by the event that causes
it, once enabled and once masked, check the logs that go with it, and clear it
by W1C. The cases are listed in the following table.

.. table:: Register and interrupt cases

   ============================  ======================================================
   Case                          Covers
   ============================  ======================================================
   regmap_header_matches_spec    header offsets, reset values, access masks and IRQ bits
                                 against the specification
   regmap_reset_values           every register's reset value
   regmap_rw_ro_and_strobes      RW bits with ones, zeros and random data in every byte
                                 lane and random strobes, RO bits ignore writes
   regmap_w1s_w1c_wc             W1S reads zero, W1C cleared by one only, WC cleared by
                                 any write
   regmap_unmapped_pslverr       PSLVERR and zero data on every unmapped word, with no
                                 mapped register changed
   regmap_start_side_effects     INIT_START, FSW_CTRL.REQ and CAT_CTRL.START with BUSY
                                 in the first read, restored training results
   regmap_clear_side_effects     ECC_COUNTn clears its counts, poison count and first
                                 error, REF_DEBT_MAX clear
   regmap_scrub_count_clear      SCRUB_COUNTn clear
   irq_init_done, irq_decerr,    one case per source or group of sources: INIT_DONE,
   irq_mr4, irq_ecc_ce_ue,       DECERR, MR4, ECC_CE and ECC_UE, ECC_LIMIT, FSW_DONE,
   irq_ecc_limit,                FSW_ABORT and FSW_REFUSED with FSW_ABORT_LOG,
   irq_fsw_done_abort_refused,   FSW_FATAL with FSW_FATAL_LOG, CAT_DONE and CAT_FAIL with
   irq_fsw_fatal,                CAT_FAIL_LOG, REF_NEAR with REF_DEBT and REF_DEBT_MAX,
   irq_cat_done_fail,            INIT_REFUSED under traffic and during a switch
   irq_ref_near,
   irq_init_refused
   ============================  ======================================================

Coverage
========

Collection
----------

Every model that ``make test`` builds, the unit benches and the top, is
compiled with ``--coverage-line --coverage-user``, and each run writes its
counts to ``coverage.dat`` in its own test folder. ``make test`` removes the
data of earlier runs when it starts, so the suite runs once for both results.
``make coverage`` reads that data and never runs a test itself. It merges the
data with ``verilator_coverage``, keeps the points of the files listed in
``rtl/pdm_top.f``, and writes the merged data, an annotated copy of the
sources and a list of the points not hit (``gaps.txt``) to
``build/coverage``.

A line point is a statement block, an ``if`` or ``else`` block or a case arm,
and a branch point is one arm of an ``if`` or of a conditional operator, as
Verilator places them. Each point is merged over instances and builds, so it
counts as hit when any run of any bench hits it. The targets are 90 % of line
points and 90 % of branch points over the whole shipped RTL. ``make coverage``
fails in each of the following cases:

#. the line or the branch figure of the whole design is below 90 %,
#. a cover point of the checkers is not hit,
#. a bench (the top or a folder of ``dv/unit``) has no run, or a run that left
   a results file left no ``coverage.dat``,
#. a data file is empty, or a line of the merged data cannot be read,
#. a cover point in the data no longer sits on the line of its label in the
   checker, which shows data taken from an older checker,
#. an exclusion matches no line, more than one start line or no point, or one
   of its points was hit.

The figures are given per unit, and a file belongs to the unit of its name
prefix, as listed in the following table. A new file falls into its unit by
name.

.. table:: Coverage units

   ========  ==================================================================
   Unit      Files
   ========  ==================================================================
   port      ``pdm_port*``
   arb       ``pdm_arb*``
   sched     ``pdm_sched*``, ``pdm_age_matrix``
   timing    ``pdm_timing*``
   refresh   ``pdm_refresh*``
   dfi       ``pdm_dfi*``
   ecc       ``pdm_ecc*``
   scrub     ``pdm_scrub*``
   fsw       ``pdm_fsw*``
   catrain   ``pdm_catrain*``, ``pdm_train_sweep``
   regs      ``pdm_regs*``
   top       ``pdm_top``, ``pdm_chan`` and the wrappers of ``rtl/wrap``
   ========  ==================================================================

Exclusions
----------

Points that no legal stimulus can reach are listed in
``dv/coverage/exclusions.txt``, one entry a line, each with its reason. An
entry names a file and a regular expression that must match exactly one of
its lines, optionally a second one for the last line of a range, and
optionally the arm it takes (``block``, ``case``, ``if``, ``elsif``,
``else``, ``cond_then``, ``cond_else``). Entries never give line numbers, so
an entry follows its code when other changes move it, and fails loudly when
its code is changed or removed. A point that a test can reach is never
excluded, and the RTL carries no coverage pragmas. The exclusions are listed
in the following table.

.. table:: Coverage exclusions

   ===================  ======================  ===============================================
   File                 Points                  Reason
   ===================  ======================  ===============================================
   ``pdm_regs_global``  ``global_mask``,        constant functions, called only for the MASK
                        ``global_reset``        and RESET localparams of each register
   ``pdm_regs_sp``      ``sp_mask``,            as above, for the set-point words
                        ``sp_reset``
   ``pdm_ecc_mode``     default arm of the      six states in three bits, and the register
                        state case              is only loaded with a named state
   ``pdm_fsw``          default arm of the      32 states in five bits, every code
                        state case              is named
   ``pdm_refresh``      saturation of the       the debt passes POSTPONE (at most 64) only
                        shown debt at 127       when a step time-out or a fatal state
                                                outlasts the refresh budget, which the
                                                programming rule forbids, and the bound
                                                checker fails such a run at POSTPONE
   ``pdm_scrub``        position fix of a walk  the position is only ever loaded with usable
                        left outside the        lines, and ROW_BITS and TWO_RANKS may change
                        usable lines            only before INIT_START with EN low, so the
                                                EN rise reloads the position after any change
   ===================  ======================  ===============================================

Cover points
------------

The cover points are ``cover property`` statements in a block of their own at
the end of the bound checkers, and the corner that spans the sequencer and
both channels sits in ``pdm_top_checker``. They are listed in the following
table with the events they wait for. A point is merged over the instances of
its checker. The sequencer reports a wrong tag only at step 6, so the seven
abort points take every step and cause it can report.

.. table:: Cover points

   ================================  ==========  ==========================================
   Cover point                       Checker     Event
   ================================  ==========  ==========================================
   ``c_switch_sp0_sp1`` to           fsw         a switch completes, one point per ordered
   ``c_switch_sp3_sp2`` (12 points)              pair of set points
   ``c_abort_mrw_timeout``           fsw         abort at step 1 (MRW) by time-out
   ``c_abort_paydown_timeout``       fsw         abort at step 2 (PAYDOWN) by time-out
   ``c_abort_ref_wait_timeout``      fsw         abort at step 3 (REF_WAIT) by time-out
   ``c_abort_drain_timeout``         fsw         abort at step 4 (DRAIN) by time-out
   ``c_abort_ack_timeout``           fsw         abort at step 5 (ACK) by time-out
   ``c_abort_ready_timeout``         fsw         abort at step 6 (READY) by time-out
   ``c_abort_ready_wrong_tag``       fsw         abort at step 6 on a ready tagged with
                                                 another set point
   ``c_training_fails_at_top``       fsw         the retry of a training of SP0, the top
                                                 set point, fails
   ``c_reset_in_training``           fsw         reset while a training is in progress
   ``c_switch_owed_writes_pending``  top         a switch request taken while a rank owes
                                                 refresh and a scheduler holds a write
                                                 reaches its paydown
   ``c_paydown_with_debt``           refresh     a switch starts its refresh paydown
                                                 while a rank owes refresh
   ``c_stop_with_writes_queued``     sched       traffic stops for a switch while writes
                                                 are held in the pool
   ``c_mr4_derate_in_switch``        refresh     an MR4 rate change during a switch that
                                                 leaves the timings derated
   ``c_mr4_turn_contested``          refresh     an MR4 read of rank 1 while the next read
                                                 of rank 0 is already owed
   ``c_zq_turn_contested``           refresh     a ZQ calibration taken for rank 1 while
                                                 both ranks owe one
   ``c_full_with_line_hazard``       sched       all 32 entries valid, one of them blocked
                                                 by an entry of the same line
   ``c_every_merge_line``            sched       all eight merge lines held at once
   ``c_fill_meets_write_back``       sched       an ECC fill and an ECC write-back of the
                                                 same line held together
   ``c_scrub_corrects_word``         sched       a scrub's merge report with a corrected
                                                 word
   ``c_uncorrectable_word``          dfi         a double-bit error in a word read by a
                                                 host read or a read-modify-write
   ``c_scrub_uncorrectable_word``    dfi         a double-bit error in a word read by a
                                                 scrub
   ``c_rob_bank_full``               port        every reorder-buffer slot of one channel
                                                 taken
   ``c_rob_full``                    port        every reorder-buffer slot of both
                                                 channels taken
   ``c_leveling_exit``               dqtrain     the first leveling exit of an attempt
   ``c_session_cut``                 dqtrain     a leveling entry after an exit in the same
                                                 attempt
   ``c_read_eye``                    dqtrain     a RDDQ_CAL
   ``c_write_eye``                   dqtrain     a RD_FIFO
   ``c_baseline``                    dqtrain     an oscillator baseline request
   ``c_point_cut``                   dqtrain     run falling inside a point
   ``c_rank_pass``                   dqtrain     a rank trained
   ``c_retry``                       dqtrain     a failed first attempt
   ``c_fail_leveling`` to            dqtrain     a rank failed on leveling, the read eye
   ``c_fail_write`` (3 points)                   or the write eye
   ================================  ==========  ==========================================

Directed coverage cases
-----------------------

The cases below were added to the unit benches for points that the other
cases left unhit. Each checks its results against the bench's reference
model. They are listed in the following table.

.. table:: Directed coverage cases

   ====================================  ========  ==============================================
   Case                                  Bench     Reaches
   ====================================  ========  ==============================================
   ``cover_slow_rates``                  refresh   MR4 rates 4X and 2X on both ranks, so the
                                                   worse rate stretches the interval
   ``cover_zero_mr4_interval``           refresh   an MR4_INTERVAL of zero, both ranks polled
                                                   in turn
   ``cover_zero_zq_interval``            refresh   a ZQ_INTERVAL of zero, both ranks calibrated
                                                   in turn
   ``cover_short_zq_calibration``        sched     a tZQCAL shorter than the engine's loop time
   ``cover_full_pool_line_hazard``       sched     all 32 entries held, host hits of a few
                                                   lines waiting on each other and the channel
                                                   entries taken by fills and write-backs,
                                                   while traffic is stopped
   ``cover_decerr_one_rank_rows15``      port      DECERR with one rank and 15 row bits
   ``cover_full_width``                  catrain   a window over all 64 taps, reported as
                                                   width 63, at MIN_WIDTH 4 and 63
   ``forward_younger_queued_write``      ecc       two sector writes queued behind two fills
                                                   back to back, and a RD of the younger one
                                                   answered from the second queue slot
   ``test_request_after_ack_low``        fsw       step 5 entered with the acknowledge of the
                                                   last handshake still high, the request
                                                   raised only after it falls
   ``cover_zero_patterns``               catrain   a CAT_CFG1.PATTERNS of zero on both ranks:
                                                   no pattern sent, every point passing and
                                                   the result of an eye open everywhere
   ====================================  ========  ==============================================

Results
=======

The figures below were measured by ``make test`` on the release state. The
throughput case runs 20,000 cycles at SP0 of 64-byte bursts, two writes to
one read, with sequential lines per port and no bank shared between ports. It
counts data beats on both PHY interfaces against two beats per cycle. The
shared-bank case (``throughput_sp0_bank_collisions``) spreads the streams over
every bank of both ranks with BANK_XOR on. The ECC-on case
(``ecc_throughput_sp0``) runs the traffic of the first case and counts only
the beats of host lines. The blackout figures are the worst of the two walks
of ``switch_every_pair`` for each ordered pair. The late-refresh figures come
from ``switch_refresh_late_before_blackout``, where tRFCpb is the old set
point's register (140 ns or more). The debt figure is the highest device debt
sampled in ``switch_hot_long_ack_to_ready`` against the device limit of eight
tREFI. These figures were taken from a ``make test`` run of the continuous
integration script at commit b6c2076.
``make test`` prints every figure at its end.

.. table:: Measured results

   ==========================================  ===========  ===========  =============
   Figure                                      Target       Measured     Make target
   ==========================================  ===========  ===========  =============
   data-bus efficiency, ECC off, SP0           80 %         93.3 %       make test
   data-bus efficiency, ECC off, SP0, shared   80 %         93.3 %       make test
   banks
   host-beat efficiency, ECC on, SP0           68 %         78.3 %       make test
   page-hit read efficiency, SP0               none         99.4 %       make test
   column command spacing on page hits         4 cycles     4 cycles     make test
   blackout edges outside tFC, SP0 to SP1      64           39           make test
   blackout edges outside tFC, SP0 to SP2      64           40           make test
   blackout edges outside tFC, SP0 to SP3      64           36           make test
   blackout edges outside tFC, SP1 to SP0      64           32           make test
   blackout edges outside tFC, SP1 to SP2      64           31           make test
   blackout edges outside tFC, SP1 to SP3      64           31           make test
   blackout edges outside tFC, SP2 to SP0      64           33           make test
   blackout edges outside tFC, SP2 to SP1      64           27           make test
   blackout edges outside tFC, SP2 to SP3      64           28           make test
   blackout edges outside tFC, SP3 to SP0      64           35           make test
   blackout edges outside tFC, SP3 to SP1      64           29           make test
   blackout edges outside tFC, SP3 to SP2      64           22           make test
   blackout edges outside tFC, late refresh    64           38           make test
   REFPB to FSP-OP, shortest, late refresh     tRFCpb       245 ns       make test
   device refresh debt, hot long window        64           40           make test
   CA training delay within one tap of the     95 %         100.0 %      make test
   eye centre (section 4.4)
   data-bus efficiency, ECC off, SP0,          80 %         93.3 %       make test
   tracking on
   host-beat efficiency, ECC on, SP0,          68 %         78.5 %       make test
   tracking on
   write delay from the moving centre, short   1 tap        1 tap        make test
   drift form
   ==========================================  ===========  ===========  =============

The last three rows come from ``throughput_sp0_tracking``,
``ecc_throughput_sp0_tracking`` and ``dqtrain_drift_tracking_short`` at
commit 47b8f91, run one by one outside the continuous integration script,
and the same figures came at 98e61a2.
The tracked short form made 24 measurements per rank with no WR outside the
write eye, and 12 of its oscillator stops were accepted late (the latest 56
cycles past RUN) and measured again. The untracked short form left the eye
with 860 WRs in 22,528 cycles. The full drift forms of ``make stress`` were
not run.

The case ``rdret_latency_past_limit`` must fail on the read
tracking FIFO overflow assertion, and passes only when it does.

The coverage figures below were measured by ``make coverage`` over the
``make test`` run of the continuous integration script at commit 37d5f81.
It read 376 data sets and left out 67 points under the 8 exclusions of
``dv/coverage/exclusions.txt``, and all 35 cover points were hit. The
targets are 90 % of line points and 90 % of branch points over the whole
design.

.. table:: Coverage figures

   ==========  =============  ========  =============  ========  ===============
   Unit        Line points    Lines     Branch points  Branches  Make target
   ==========  =============  ========  =============  ========  ===============
   arb         27/27          100.0 %   52/52          100.0 %   make coverage
   catrain     23/23          100.0 %   66/66          100.0 %   make coverage
   dfi         54/54          100.0 %   156/156        100.0 %   make coverage
   ecc         55/55          100.0 %   106/106        100.0 %   make coverage
   fsw         121/121        100.0 %   264/264        100.0 %   make coverage
   port        67/67          100.0 %   124/124        100.0 %   make coverage
   refresh     95/95          100.0 %   105/105        100.0 %   make coverage
   regs        68/68          100.0 %   106/106        100.0 %   make coverage
   sched       90/90          100.0 %   130/130        100.0 %   make coverage
   scrub       20/20          100.0 %   15/15          100.0 %   make coverage
   timing      22/22          100.0 %   38/38          100.0 %   make coverage
   top         16/16          100.0 %   24/24          100.0 %   make coverage
   design      658/658        100.0 %   1186/1186      100.0 %   make coverage
   ==========  =============  ========  =============  ========  ===============

Four points were left unhit at the earlier commit cfa7437. Three of them are
now reached by directed cases and one is excluded, as listed in the
following table. The cover points ``c_mr4_turn_contested`` and
``c_zq_turn_contested`` were added after that commit, and only the refresh
bench runs hit them.

.. table:: Points not hit at commit cfa7437

   ==================  ============================================================
   File                Point and what now covers it
   ==================  ============================================================
   ``pdm_catrain``     a CAT_CFG1.PATTERNS of zero, reached by
                       ``cover_zero_patterns`` (208 points on two ranks)
   ``pdm_scrub``       the position fix for a walk left outside the usable rows,
                       excluded because only a change of ROW_BITS or TWO_RANKS
                       while EN is set can reach it
   ``pdm_ecc_data``    forwarding from the younger of two queued sector writes to
                       a read, reached by ``forward_younger_queued_write``
   ``pdm_fsw``         step 5 entered with the acknowledge of the last handshake
                       still high, reached by ``test_request_after_ack_low``
   ==================  ============================================================

Mutant table
============

The release mutant table holds 36 deliberate test bugs. Each is a one-line
fault in the RTL, kept as the old text of its line, the new text, the unit
test that must catch it and the last result. ``make mutants`` applies every
mutant to its own copy of the tree under the build folder, never to the
product, and runs the named tests there. CI runs it after ``make test``.

Draw
----

The lines were drawn once at commit 8bb06c5 by the draw script beside the
table, with ``shuf`` reading a fixed seed per unit and kind. A candidate line
is a statement of a unit's files (an assignment, an if or case condition, a
case label or a continuation of one of these). It is control when it is a
condition or assigns a state, valid, ready, enable, grant, hold or busy
signal, and data otherwise. The 30 mutants are shared among the units by
their number of candidate lines, at least one each, and half of them are
control. The shares are given in the following table.

.. table:: Mutant shares

   ========  ===============  =======  ====
   Unit      Candidate lines  Control  Data
   ========  ===============  =======  ====
   port      430              2        1
   arb       138              0        1
   sched     465              2        2
   timing    142              1        0
   refresh   305              1        1
   dfi       372              1        2
   ecc       305              1        1
   scrub     80               1        0
   fsw       824              3        3
   catrain   191              1        1
   regs      573              2        3
   total     3825             15       15
   ========  ===============  =======  ====

Where a drawn line is not unique in its file, the old text also holds the
lines above it, and only the drawn line changes. The text is matched with
any run of white space standing for any other. A drawn line whose text later
moved to another file keeps its text and names the new file, which is how
the five sequencer lines drawn in ``pdm_fsw.v`` now name ``pdm_fsw_seq.v``.
The window and code-choice logic of CA training moved from ``pdm_catrain.v``
into ``pdm_train_sweep.v`` with its signals renamed, so
``catrain_vrun_step_two`` names the new file and carries the same fault on
the renamed line.
A drawn line deleted by a later fix is replaced once, from the same file and
kind, by the draw script's ``--replace`` option, which applies the same
``shuf`` procedure with the seed of the unit and kind followed by
``-replace``. One drawn line has been deleted. The line of the write-back
valid in ``pdm_sched_adm.v`` went when scheduler admission came to share its
free-slot encoders, and ``sched_fill_stage_b_dropped`` was drawn in its place
at b2442fc.

Second draw
-----------

The DQ training units came after the first draw, so six more lines were drawn
from them at commit 6e7167e, with the same candidate rules, shares and
``shuf`` procedure and a seed of their own (``draw.py --draw second``, kept
in ``draw2.txt``). Three of the six are control and three data. The sweep
unit ``pdm_train_sweep.v`` is also a file of the first draw's catrain unit,
so every line that a row of the first draw already holds is left out of the
second pool (the run-length line of ``catrain_vrun_step_two``). A deleted
line of this draw is replaced with ``--draw second --replace``, which takes
the unit and seed of the second draw. The shares are given in the following
table.

.. table:: Mutant shares of the second draw

   ========  ===================================  ===============  =======  ====
   Unit      Files                                Candidate lines  Control  Data
   ========  ===================================  ===============  =======  ====
   sweep     pdm_train_sweep.v                    80               1        0
   dqtrain   pdm_dqtrain.v, pdm_dqtrain_data.v    359              1        2
   dqdrift   pdm_dqdrift.v                        179              1        0
   dfilane   pdm_dfi_lane.v                       44               0        1
   total                                          662              3        3
   ========  ===================================  ===============  =======  ====

The faults written on the six lines are listed in the following table.

.. table:: Mutants of the second draw

   ==========================  =============================================  ==========================
   Mutant                      Fault                                          Named test
   ==========================  =============================================  ==========================
   sweep_valid_bit_below       the valid flag of a window entry read one bit  catrain
                               low, from the top bit of the start tap         ``test_exact_random_eyes``,
                                                                              ``test_random_tables``
   dqtrain_final_label_choose  the width-check arm labelled ST_CHOOSE, as     dqtrain
                               the arm above it                               ``test_retry_passes``
   dqtrain_point_miss_kept     the lane miss flags of a point not cleared     dqtrain
                               when the point starts                          ``test_retry_passes``
   dqtrain_lev_sent_zero       the first leveling pulse of a tap not counted  dqtrain
                                                                              ``test_retry_passes``
   dqdrift_lo_skips_hi         the MRR of OSC_LO followed by the wait for     dqdrift
                               the responses, with no MRR of OSC_HI           ``dqdrift_interval_order``
   dfilane_vref_rank_crossed   the read VREF code of each rank taken from     dfi ``dfi_lane_delays``
                               the other rank's field
   ==========================  =============================================  ==========================

The three DQ trainer rows name ``test_retry_passes``, which checks three
whole trainings and their repeats against the expected sweep. They first
named ``test_accuracy``, ``test_random_settings`` and
``test_leveling_sessions``, but ``test_accuracy`` trains 200 eyes and had not
finished on the unmodified copy after 9 min, so that run was stopped before
any result.

Kill rules
----------

A mutant is killed only when every named test was collected and ran and at
least one failed, through a bound assertion, a mismatch with a reference
model or a testbench's cycle watchdog. A build error, a skipped test, a
missing pytest summary or a wall-clock time-out of 900 s is no kill, and it
fails the run. So does an old text that is not found exactly once in its
file, which the runner reports before it starts. Every bench named in the
table also runs its named tests once on an unmodified copy, and a failure
there fails the run. A surviving mutant must get a new test, be proved
equivalent by eqy (a proof file named after the mutant in the ``proofs``
folder beside the table) or be waived with a written reason, and at most two
may be waived. The run prints the counts and fails on any mutant that is
neither killed, proved nor waived.

Results
-------

The first run of the table killed 26 mutants. The four survivors, listed in
the following table, were not redrawn and the RTL was not changed. Each got
a new test of its unit bench, which passed on an unmodified copy and failed
on the mutant, and the table now names that test.

.. table:: Survivors of the first run

   ==========================  ==========================================  ==============================
   Mutant                      Why the named test missed it                New test
   ==========================  ==========================================  ==============================
   dfi_check_store_no_valid    the bench drove the idle admission bus to   ``dfi_rmw_merge_idle_bus``,
                               zero and ran admissions back to back, so    merges on an idle bus that
                               the unqualified store never changed a slot  carries random entry, beat,
                               before its write                            data and strobes
   dfi_col_plus_one            no DFI case checked the column of an RD or  ``dfi_column_fields``
                               WR on the PHY port
   fsw_recovery_skips_ack      the recovery checks did not look at         ``test_abort_recovery_window``
                               ``fsw_freq_window``
   catrain_vrun_step_two       doubled run lengths keep their order        ``test_full_code_table``, three
                               unless a run of all 32 codes wraps the      sweeps of 32 codes that all
                               counter, and no case swept such a table     pass at the centre tap
   ==========================  ==========================================  ==============================

The six mutants of the second draw were killed by the first tests named for
them, so no new test was needed. Each run on its own copy ended as listed in
the following table, and the named tests passed on an unmodified copy of
every bench.

.. table:: Kills of the second draw

   ==========================  ==================================================
   Mutant                      How the named test failed
   ==========================  ==================================================
   sweep_valid_bit_below       bound assertion ``a_pattern_code_range`` of the
                               CA training checker, in both named tests
   dqtrain_final_label_choose  cycle watchdog of the DQ training bench, the
                               training not ended within its budget
   dqtrain_point_miss_kept     the repeat of a training that must pass failed
                               its read eye, against the expected sweep
   dqtrain_lev_sent_zero       three leveling pulses at one tap with
                               LEV_SAMPLES 2
   dqdrift_lo_skips_hi         the tracker waited for an OSC_HI response that
                               it never asked for, so later measurement dues
                               were not started within 400 cycles
   dfilane_vref_rank_crossed   ``phyN_lane_rd_vref`` differing from the
                               expected fields from the first load on
   ==========================  ==================================================

The counts are given in the following table. The first 30 mutants were last
run in full by ``make mutants`` in the continuous integration script at
commit 37d5f81, with eight jobs on a machine shared with a netlist
simulation. The six of the second draw were run alone at commit 2ae5945 by
``make mutants`` with ``MUTANT_FLAGS=--only`` naming them and two jobs, on a
machine shared with other runs. The whole table of 36 has not yet been run
in one ``make mutants``.

.. table:: Mutant results

   =================================  ==========================  ===========  =============
   Figure                             Target                      Measured     Make target
   =================================  ==========================  ===========  =============
   mutants killed by the named test   36, at most two waived      30 of the    make mutants
                                                                  first 30,
                                                                  6 of the
                                                                  second 6
   survived, proved, waived           no unproved, unwaived       0, 0, 0      make mutants
                                      survivor
   wall time                          well under 10 min, 8 jobs   348 s for    make mutants
                                      in CI                       the first
                                                                  30 with 8
                                                                  jobs, 358 s
                                                                  for the
                                                                  second 6
                                                                  with 2 jobs
   =================================  ==========================  ===========  =============

In ``fsw_drain_rank0_only`` the switch check of ``test_switch_every_pair``
reports the missing FSP-OP of rank 1 and then fails on the missing write
itself. This was seen in a run of that mutant alone
(``dv/mutants/release.py --only fsw_drain_rank0_only``) after the check was
changed.

Formal proofs
=============

The proofs run under SymbiYosys in ``make formal``, which CI runs after
``make test``. Each harness in ``dv/formal`` drives one unit from free inputs,
assumes what the unit's neighbours guarantee, and keeps a shadow of the unit's
state written from its interface alone. Yosys takes only immediate assertions
and one-expression clocked assertions, so every property is written once as an
immediate assertion in the harness and once as a concurrent twin in the unit's
bound checker, where ``make test`` runs it on every bench. The twins are
listed in the following table.

.. table:: Harness properties and their checker twins

   ====================================  ======================================
   Harness property                      Checker twin
   ====================================  ======================================
   ``a_sched_adm_free``                  ``a_entry_adm_not_held``
   ``a_sched_adm_line_fill`` and pairs   ``a_entry_adm_apart``
   ``a_sched_valid``                     ``a_entry_valid_shadow``
   ``a_sched_cmd_held``                  ``a_entry_cmd_final_due``
   ``a_sched_free_once``                 ``a_entry_free_after_final``
   ``a_sched_merge_owner``               ``a_merge_line_unique``
   ``a_sched_starve_load``               ``a_starve_load``
   ``a_sched_starve_urgent``             ``a_starve_urgent``
   ``a_sched_starve_older``              ``a_starve_older``
   ``a_sched_starve_blocker``            ``a_blocker_older``
   ``a_sched_starve`` (not proven)       ``a_starve_bound``
   ``a_sched_head_def``                  ``a_head_oldest``
   ``a_sched_head_bank``                 ``a_head_bank``
   ``a_sched_head_dir``                  ``a_head_dir``
   ``a_sched_head_final``                none
   ``a_sched_head_col_cand``, ``_act``   ``a_head_cand``
   and ``_pre_cand``
   ``a_sched_head_win``                  ``a_head_win``
   ``a_sched_head_mask``                 ``a_head_mask``
   ``a_sched_head_step``                 ``a_head_step``
   ``a_permit_act_rise``, ``_pre_``,     ``a_act_permit_rise``,
   ``_rd_`` and ``_wr_rise``             ``a_pre_permit_rise``,
                                         ``a_col_permit_rise``
   ``a_permit_act_floor``, ``_pre_``,    ``a_act_permit_floor``,
   ``_rd_`` and ``_wr_floor``            ``a_pre_permit_floor``,
                                         ``a_col_permit_floor``
   ``a_permit_act_hold``, ``_pre_``,     ``a_act_permit_hold``,
   ``_rd_`` and ``_wr_hold``             ``a_pre_permit_hold``,
                                         ``a_rd_permit_hold``,
                                         ``a_wr_permit_hold``
   ``a_timing_mpc_rd_rise``, ``_floor``  ``a_mpc_rd_ready_exact`` and
   and ``_hold``, and their ``_wr_``     ``a_mpc_wr_ready_exact`` (exact
   twins                                 model)
   ``a_timing_copy``, ``_load``,         none
   ``_value``, ``_bank_cnt``,
   ``_rank_cnt``, ``_rtw_cnt``,
   ``_since`` and ``_mpc_since``
   ``a_refresh_forced_count``            ``a_forced_refresh_count``
   ``a_refresh_forced_credit``           none
   ``a_refresh_yield_block``,            ``a_yield_block``,
   ``a_refresh_yield_once``,             ``a_yield_once``,
   ``a_refresh_yield_late``              ``a_yield_late``
   ``a_refresh_debt_limit`` (leveling)   ``a_debt_postpone_rank0``, ``_rank1``
   ``a_refresh_hold_engine`` (leveling)  ``a_hold_engine_step``
   ``a_lev_only_mrw``                    ``a_lev_only_mrw``
   ``a_lev_no_refresh``                  ``a_lev_no_refresh``
   ``a_lev_no_open_zq``                  ``a_lev_no_open_zq``
   ``a_no_mrr_in_dq_training``           ``a_no_mrr_in_dq_training``
   ``a_tags_pin_count``                  ``a_pin_users``
   ``a_tags_unique``                     ``a_tag_unique``
   ``a_tags_victim_free``                ``a_victim_free``
   ``a_tags_wait_entry``                 ``a_wait_names_fill``
   ``a_tags_copy_owed``                  ``a_copy_owed``
   ``a_tags_owed_dirty``                 none
   ``a_copy_done_entry``                 ``a_copy_done_order``
   ``a_copy_in_flight``                  ``a_copy_in_flight``
   ``a_copy_line_held``                  ``a_copy_line_held``
   ``a_victim_no_fill``                  ``a_copy_no_fill``
   ``a_victim_no_sector_write``          ``a_copy_no_sector_write``
   ``a_victim_no_drain``                 ``a_copy_no_drain``
   ``a_victim_bank0``                    ``a_copy_no_bank0_write``
   ``a_victim_bank1``                    ``a_copy_no_bank1_write``
   ``a_victim_lines_exact``              ``a_copy_lines_exact``
   ``a_victim_queue_pinned``             ``a_queue_line_pinned``
   ``a_queue_hold_length``               ``a_wr_hold_length``
   ``a_queue_write_unheld``,             none
   ``a_queue_rise_room``,
   ``a_queue_drained_room``
   ``a_victim_start_no_fill``,           none
   ``a_victim_start_no_sector_write``
   ``a_tags_evict_free`` (assumed by     ``a_copy_start_free``
   the victim harness)
   ``a_withdraw_wr``                     ``a_wr_line_out_before``
   ``a_withdraw_fill``                   none
   ``a_withdraw_rd``                     ``a_copy_not_during_capture``
   ``a_track_beat_record``               ``a_track_beat_record``
   ``a_track_count``                     ``a_track_count_shadow``
   ``a_r_id_open``                       ``a_r_id_open``
   ``a_a_last``, ``a_b_last``            ``a_r_last_in_order``
   ``a_a_whole``, ``a_b_whole``          ``a_r_burst_whole``
   ``a_start_b_after_a``                 ``a_r_start_id_order`` and
                                         ``a_r_start_in_order``
   ``a_pair_order``, ``a_r_b_after_a``   ``a_r_last_in_order``
   ====================================  ======================================

A proof counts only when its engine ends in PASS. A failed, undecided or
timed-out proof fails ``make formal``, and every proof has a time-out of
1,200 s. A proof whose assumptions left only trivial states would also pass, so
every harness has a cover run as well, which fails unless each of its cover
statements is reached. The covers show entry reuse in both pools, both pools
busy, three admissions in one cycle and every kind of release, an urgent
head and a wait of 24 counted cycles in the starvation harness, a head's PRE
on a row miss and a head step of 4 counted cycles (a third of its bound) in
the head harness, a permit of each kind rising exactly when its longest
rule, a count of at least 6 cycles, runs out, a fall of each kind, and an
ACT permit held past every plain rule by derating, an MPC RD permit rising
exactly when its longest rule runs out and a fall of the MPC WR permit in the
timing harness,
two forced refresh commands of a rank between ticks, a forced REFAB, a
forced command and a yield with refresh owed while the head waits, and the
one unforced REFPB of a wait in its second cycle in the refresh harness,
shared ECC
lines, fill waits, an eviction beside a shared line, a flush, a write-back
while a line owes a copy, three victim
copies in flight, a sector write and a fill beat to other lines during a copy,
a WR and a fill RD of a copied line held for three cycles and taken once the
copy ends, a WR held for the line of the waiting copy, a cache WR and a fill
RD withdrawn by the scheduler, a full and a wrapped read tracking FIFO, two port reads of
one ID with channel data and different lengths, one of whose lines came back
from the channel ahead of the other's, a read of the other ID that overtakes
them, a read that the R engine holds behind an older read of its ID
although its first line is back, and in the data harness a marked beat of
the second line of a burst leaving R.

Sizes
-----

The sizes of the harnesses and the reasons they are enough are listed in the
following table.

.. table:: Harness sizes

   ==================  =====================  ==========================================
   Unit                Size                   Reason
   ==================  =====================  ==========================================
   ``pdm_sched``       10 entries, 2 host     A scrub is admitted only while the pool
                       and 8 channel          keeps room for its own three entries, two
                                              for the next host line and up to three for
                                              the line ahead, so a smaller pool would
                                              admit scrubs only part of the time. Every
                                              rule of an entry is per index, and two
                                              host entries give reuse and two host lines
                                              in flight. One bank bit, one row bit and
                                              one column bit keep hits, misses and
                                              conflicts.
   ``pdm_sched``       4 entries, 2 host and  The countdowns, their load and the age
   (starvation)        2 channel              order are per entry and per pair, so four
                                              entries give every pair of kinds. Two
                                              channel entries are the fewest that admit
                                              an ECC line with its fill and write-back,
                                              and at this size only while the pool is
                                              empty. Every spacing is 2 cycles,
                                              ``M``, ``F`` and ``Q`` are 2, ``T_ref``
                                              and ``U`` are 4 and SCHED_STARVE is at
                                              most 3, each small but nonzero, so every
                                              input it limits can still stall an entry.
   ``pdm_sched``       as the starvation      The head harness instantiates the
   (head)              harness                starvation harness, so its environment,
                                              figures and size are the same.
   ``pdm_timing``      spacing registers up   The whole engine. Every rule is a counter
                       to 7, DERATE up to 3,  loaded with its value less four, so values
                       permits of bank 0 of   of 5 to 7 and derated values up to 10
                       each rank, MPC         give counts of 1 to 6 cycles, and values
                       permits                of 4 or less a count of zero. Commands of
                                              every kind and MPC commands of every
                                              operation reach every bank. Every bank
                                              is the same logic, so the permits of one
                                              bank per rank stand for the others, and
                                              the banks left unread drop out.
   ``pdm_refresh``     two ranks, TREFI 2 to  The whole engine. Short intervals and a
                       7, POSTPONE up to 15   small POSTPONE keep the debt within a few
                                              ticks of every level (URGENT, the REFAB
                                              fallback four below POSTPONE and
                                              POSTPONE), and URGENT at least eight
                                              below POSTPONE is the programming rule.
   ``pdm_ecc_tags``    16 lines (64 in    The cache at a quarter of its lines. Rank,
                       the design)            one bank bit, one row bit and two column
                                              bits give tag hits and conflicts. Every
                                              line is the same logic, and the victim
                                              choice is the same priority pick at any
                                              width.
   ``pdm_ecc_data``    2 copy slots, 16       The whole copy engine. The banks and the
                       lines (64 in the       sector-write queue run from free inputs,
                       design)                and copy data is not checked.
   ``pdm_ecc_data``    16 lines (64 in the    The whole bank write port, sector-write
   (victim)            design), 2 copy        queue and copy engine. Write and copy data
                       slots and 4 queued     are free and not checked, because the
                       writes                 property reads only write enables and
                                              addresses.
   ``pdm_ecc_data``    4 queued writes, 16    The whole sector-write queue, both banks
   (queue)             lines (64 in the       and the read path. The copy engine is
                       design)                left idle, because a line with a queued
                                              write is never a victim.
   ``pdm_sched``       32 entries, 24 host    The whole scheduler with every input free.
   (withdrawal)        and 8 channel (full    The withdrawal is a function of the
                       size)                  presented command and the ECC inputs of
                                              the same cycle, so no scheduler state
                                              needs a constraint.
   ``pdm_dfi_rdret``   16 records (full       The whole FIFO.
                       depth)
   ``pdm_dfi_lane``    2 ranks, WL up to 255  The whole unit. The read and leveling
                       (full size)            ports are tied off, because the property
                                              reads only the write delay.
   ``pdm_port_rd``     2 IDs, 32 ROB slots    The reorder buffer depth and the burst
                       and 8 bursts (full     table are fixed sizes, not parameters, so
                       size)                  they are proven at full size. One ID bit
                                              (``AXI_ID_WIDTH`` 1) is the fewest that
                                              lets a burst overtake a burst of another
                                              ID. The port compares IDs only for
                                              equality, so two IDs give every case of
                                              one ID and of two IDs. Address bit 6
                                              spreads the lines of a burst over both
                                              channels. The ROB RAMs
                                              are replaced by a wrapper that stores the
                                              three mark bits of each beat with the
                                              registered read of the flop model and
                                              leaves the other 125 bits free, because
                                              the properties read only the marks. The
                                              data harness stores five bits, the marks
                                              and the beat number.
   ==================  =====================  ==========================================

The assumptions of each harness are listed in the following table. Inputs
not named there are free in every cycle.

.. table:: Harness assumptions

   ==================  ==========================================================
   Harness             Assumptions
   ==================  ==========================================================
   ``pdm_sched``       Reset in the first cycle only. Registers and the ECC mode
                       stay constant. A line arrives only against the credit of
                       its kind shown one cycle earlier, and a write's beats come
                       in the next three cycles with no other write between. The
                       ECC lookup answers in the admission cycle, a write-back
                       comes with an evicting line or alone in a flush, and a
                       flush starts with the channel idle and holds every line.
                       Write done, fill done, copy done and merge report each name
                       an entry that waits for one. Commands of other sources are
                       never ACT, RD or WR. Timing permits, open rows, refresh
                       holds, PHY accepts, ECC holds and copies are free.
   ``pdm_sched``       The assumptions of the scheduler harness, which it
   (starvation)        instantiates, and those of the starvation bound
                       (scheduler description, table "Assumptions of the
                       starvation bound") at the figures of the sizes table.
                       Open rows follow the accepted ACTs and PREs. The timing
                       permits are free under the permit contract that the
                       timing proof asserts, with a count of 1 for every rule,
                       so a permit is low for at most 2 cycles after a
                       command that clears it. The PHY accepts every command
                       except in a cycle taken by a refresh command, and
                       refresh commands come only for a held bank or an urgent
                       rank. Only the four banks that entries address are
                       held, and a bank or rank hold starts again only 692
                       cycles after the last one ended. Cycles in
                       which ``fsw_traffic_en`` or either of its two previous
                       values is low are not counted.
   ``pdm_sched``       The assumptions of the starvation harness, which it
   (head)              instantiates. The harness does not assume the
                       rows of that table on the number of refresh commands
                       and on the column hold cycles within one head time,
                       because its step count ends at those cycles instead.
                       The step proof also drops the limits on refresh
                       holds, completions and column holds (``LIMITS`` 0).
   ``pdm_timing``      Reset in the first cycle only. The registers are loaded
                       in the next cycle, with every spacing register at most
                       7 and DERATE at most 3, and no command is accepted in
                       that cycle or the one after. No later load and no
                       initialization. Commands, their banks and
                       ``ref_derate`` are free in every later cycle.
   ``pdm_refresh``     Reset in the first cycle only. One set-point load in
                       the next cycle, with TREFI of 2 to 7. POSTPONE at most
                       15 and URGENT at least 8 below it, both constant. Two
                       ranks, refresh on, MR4 polling, ZQ calibration,
                       pull-in, the sequencer port, frequency windows and
                       initialization off. The other commands of the channel
                       are ACT, RD, WR and PRE, and an urgent refresh command
                       is accepted ahead of them, any other only into a free
                       slot. Ready vectors, open banks, busy banks, traffic
                       and the refresh hold-off are free.
   ``pdm_ecc_tags``    Reset in the first cycle only. ECC mode and row bits stay
                       constant. Every user holds one of 32 scheduler entries,
                       only a user unpins and a waiter only after its fill. A line
                       is granted only against the room flag of the cycle before
                       and never during or just after a flush. Fill beats come in
                       order for a pending line. Invalidation comes with no line
                       held. A line enters the sector-write queue only while it
                       is held or just released.
   ``pdm_ecc_data``    Reset in the first cycle only. A write-back is admitted
                       only while the waiting copy slot is free or moves up in
                       that cycle, which the bound ECC checker asserts
                       (``a_copy_no_overflow``).
   ``pdm_ecc_data``    Reset in the first cycle only. A write-back is admitted
   (victim)            as in the copy harness. Users are counted as in the tag
                       harness, every user holds one of 32 scheduler entries and
                       only a user unpins. A copy starts only on a line without
                       users, a pending fill or a write left in the sector-write
                       queue, which the tag proof asserts (``a_tags_evict_free``).
                       A WR is presented only by an entry that still holds its
                       own pin of the line after the other unpins of that cycle
                       (not proven, checked in simulation by
                       ``a_wr_pinned_before``). The harness withdraws a WR or a
                       fill RD of a line in ``ecc_copy_lines``, as the withdrawal
                       proof shows the scheduler does, and delivers an accepted
                       WR one cycle later, as ``pdm_dfi`` registers it (read from
                       the RTL, checked in simulation by
                       ``a_wr_line_out_before``). A fill is admitted with its
                       first user to a line without a pending fill, its RD is
                       presented once, and its four beats come in order only
                       after the RD was accepted (the record order is proven by
                       the read tracking proof, the rest is read from the RTL).
   ``pdm_sched``       Reset in the first cycle only.
   (withdrawal)
   ``pdm_dfi_rdret``   Reset in the first cycle only. Read data comes only for an
                       accepted RD, and at most 16 reads are in flight, which the
                       bound checker asserts in simulation.
   ``pdm_dfi_lane``    Reset in the first cycle only. No load while the watched
                       WR has data in flight, which the bound DFI checker asserts
                       in simulation (``a_load_when_quiet``). WR accepts, update
                       requests and training are free.
   ``pdm_port_rd``     Reset in the first cycle only. Registers stay constant.
                       Every AR is a legal AXI4 read of a 128-bit port (no beat
                       wider than the bus, no reserved burst type, wrap bursts of
                       2, 4, 8 or 16 beats on an aligned address, and no INCR
                       burst across a 4 KB boundary). Each channel returns every
                       beat of a line request it took exactly once, in any order
                       and at any time after the request, while beats of other
                       ports are free. Request ready, R ready, the DECERR report
                       and the initialization flag are free. Bits 0 to 2 of
                       ARQOS mark at most one read A, one later read B of the
                       ID of A and one later read C of the other ID, and are
                       zero on every other read. A channel beat carries the
                       marks of its line request's QoS in data bits 0 to 2.
                       QoS only travels with the line requests, so the marks
                       lose no generality. The cover runs also fix the
                       configuration, keep every read to one aligned line and
                       take no unmarked read after A. In the data harness the
                       marks of every read are free, a channel beat also
                       carries its beat number in data bits 3 and 4, and its
                       cover run reads four beats from byte 32 of a line, so
                       that every read spans two lines.
   ==================  ==========================================================

Every proof is unbounded, by k-induction or by ``abc pdr``, except the port
order and port data runs, the per-bank ACT hold step, the debt run across
quiesces and the three runs beside write leveling, which are bounded runs from
reset. The induction step assumes ``k`` consecutive states that meet every
assertion, which covers the pick and admission pipeline registers, at most
two cycles deep. The longer-lived state
(entry fields and phases, pool counts, merge line flags, the write count, the
age order, FIFO pointers and stored records) is tied to the shadow by
strengthening assertions, which are part of the proof. The cover runs are
bounded, and each depth is at or past the step in which the last cover of
its harness is reached.

List of proofs
--------------

The proofs that ``make formal`` runs are listed in the following table under
the names that ``dv/formal/run.py`` takes. The depth and engine are those of
each proof's SymbiYosys file, and an unbounded PDR proof is shown as ``pdr``,
because PDR has no induction depth. The results and run times of each landing
are given in the README.

.. table:: Formal proofs

   ===========================  ===================================================================================================================================================================  ====================  =========================================================================================================================================================================================  ===================  ===============
   Proof                        Property                                                                                                                                                             Unit                  Size                                                                                                                                                                                       Depth                Engine
   ===========================  ===================================================================================================================================================================  ====================  =========================================================================================================================================================================================  ===================  ===============
   ``sched_noloss``             scheduler entries neither lost nor duplicated, no WR to a held rank                                                                                                  ``pdm_sched``         10 entries (2 host, 8 channel), free WR hold per rank                                                                                                                                      unbounded (k 5)      smtbmc bitwuzla
   ``sched_reach``              scheduler harness reaches reuse, every release and a WR withdrawn by its hold                                                                                        ``pdm_sched``         10 entries (2 host, 8 channel), free WR hold per rank                                                                                                                                      cover, 12 cycles     smtbmc yices
   ``sched_starve``             scheduler entries urgent within SCHED_STARVE in age order, blockers older                                                                                            ``pdm_sched``         4 entries (2 host, 2 channel), T_x 2, M F Q 2, T_ref U 4, SCHED_STARVE up to 3, free WR hold per rank                                                                                      unbounded (k 5)      smtbmc yices
   ``sched_starve_reach``       starvation harness reaches an urgent head and a long wait                                                                                                            ``pdm_sched``         4 entries (2 host, 2 channel), T_x 2, M F Q 2, T_ref U 4, SCHED_STARVE up to 3, free WR hold per rank                                                                                      cover, 30 cycles     smtbmc yices
   ``sched_head``               scheduler head as described, keeps bank and direction, wins its pick, gives way, a held WR exempt from its candidate and the rank mask                               ``pdm_sched``         4 entries (2 host, 2 channel), T_x 2, M F Q 2, T_ref U 4, SCHED_STARVE up to 3, free WR hold per rank                                                                                      unbounded (k 5)      smtbmc yices
   ``sched_head_step``          scheduler head's command accepted within 12 counted cycles of its permit, count ended while its WR is held                                                           ``pdm_sched``         4 entries (2 host, 2 channel), T_x 2, M F Q 2, T_ref U 4, SCHED_STARVE up to 3, free WR hold per rank                                                                                      unbounded (k 11)     smtbmc yices
   ``sched_head_reach``         head harness reaches a row miss, refresh in its slot, a withdrawn head, every rule, a held WR turned to and accepted                                                 ``pdm_sched``         4 entries (2 host, 2 channel), T_x 2, M F Q 2, T_ref U 4, SCHED_STARVE up to 3, free WR hold per rank                                                                                      cover, 20 cycles     smtbmc yices
   ``timing``                   timing permits rise within their longest rule, never before the shortest, fall only at a command                                                                     ``pdm_timing``        spacing registers up to 7, DERATE up to 3, commands to every bank, permits of bank 0 of each rank and MPC permits                                                                          unbounded (k 10)     smtbmc yices
   ``timing_reach``             timing harness reaches a rise at the longest and a derated rule, and falls                                                                                           ``pdm_timing``        spacing registers up to 7, DERATE up to 3, commands to every bank, permits of bank 0 of each rank and MPC permits                                                                          cover, 14 cycles     smtbmc yices
   ``refresh``                  forced refresh of a rank within its ticks plus POSTPONE - URGENT + 1, refresh yields to a waiting head                                                               ``pdm_refresh``       TREFI 2 to 7, POSTPONE up to 15, two ranks, either refresh mode, no MR4, ZQ or pull-in                                                                                                     unbounded (pdr)      abc pdr -l
   ``refresh_reach``            refresh harness reaches forced bursts, a yield and the unforced REFPB of a wait                                                                                      ``pdm_refresh``       TREFI 2 to 7, POSTPONE up to 15, two ranks, either refresh mode, no MR4, ZQ or pull-in                                                                                                     cover, 24 cycles     smtbmc yices
   ``refresh_level``            ACT hold from its flop equals the URGENT compare of the present debt while URGENT is unchanged                                                                       ``pdm_refresh_rank``  one rank, every input free                                                                                                                                                                 unbounded (k 2)      smtbmc yices
   ``refresh_level_reach``      hold level harness reaches a hold and a hold that lags a URGENT change                                                                                               ``pdm_refresh_rank``  one rank, every input free                                                                                                                                                                 cover, 24 cycles     smtbmc yices
   ``refresh_debt``             refresh debt of a rank within POSTPONE while traffic runs                                                                                                            ``pdm_refresh``       TREFI 12 to 15, POSTPONE up to 15, one rank, rows in banks 0 and 1, either refresh mode, T_close 2, T_permit 2, no MR4, ZQ, pull-in or quiesce                                             unbounded (pdr)      abc pdr -l
   ``refresh_debt_quiesce``     refresh debt of a rank within POSTPONE across quiesces that end at POSTPONE                                                                                          ``pdm_refresh``       TREFI 12, POSTPONE 8, one rank, rows in banks 0 and 1, either refresh mode, T_close 2, T_permit 2, quiesces while the debt is below POSTPONE                                               bounded, 120 cycles  abc bmc3
   ``refresh_hold``             per-bank: engine share of an ACT hold step within 3 owed cycles                                                                                                      ``pdm_refresh``       TREFI 12, POSTPONE up to 11, one rank, rows in banks 0 and 1, per-bank mode, T_close 2, T_permit 2, no MR4, ZQ, pull-in or quiesce                                                         unbounded (pdr)      abc pdr -l
   ``refresh_hold_step``        per-bank: forced REFPB within 2 T_close + T_permit + 5 of the ACT hold or the last one                                                                               ``pdm_refresh``       TREFI 12, POSTPONE up to 11, one rank, rows in banks 0 and 1, per-bank mode, T_close 2, T_permit 2, no MR4, ZQ, pull-in or quiesce                                                         bounded, 100 cycles  abc bmc3
   ``refresh_hold_ab``          all-bank: forced REFAB within 2 T_close + T_permit + 5 of the ACT hold or the last one, engine share within 3                                                        ``pdm_refresh``       TREFI 12, POSTPONE up to 11, one rank, rows in banks 0 and 1, all-bank mode, T_close 2, T_permit 2, no MR4, ZQ, pull-in or quiesce                                                         unbounded (pdr)      abc pdr -l
   ``refresh_hold_reach``       hold harness reaches the longest step, a forced REFPB and REFAB, a held bank closed at its limit                                                                     ``pdm_refresh``       TREFI 12 to 15, POSTPONE up to 15, one rank, rows in banks 0 and 1, either refresh mode, T_close 2, T_permit 2, no MR4, ZQ, pull-in or quiesce                                             cover, 40 cycles     smtbmc yices
   ``refresh_lev_debt``         refresh debt of a rank within POSTPONE in DQ training with leveling sessions                                                                                         ``pdm_refresh``       TREFI 24, POSTPONE up to 15, two ranks, either refresh mode, T_permit 2, one DQ training, debt within POSTPONE up to 6 cycles after a leveling exit, no MR4, ZQ, pull-in or hold-off       bounded, 56 cycles   abc bmc3
   ``refresh_lev_debt_edge``    refresh debt of a rank within POSTPONE in DQ training with leveling sessions, per-bank interval of 2 cycles                                                          ``pdm_refresh``       TREFI 8, POSTPONE up to 15, two ranks, either refresh mode, T_permit 2, one DQ training, debt within POSTPONE up to 6 cycles after a leveling exit, no MR4, ZQ, pull-in or hold-off        bounded, 40 cycles   abc bmc3
   ``refresh_lev``              no refresh command to a leveling rank, which takes MRW only, engine share of an ACT hold within 3 outside leveling                                                   ``pdm_refresh``       TREFI 24, POSTPONE up to 15, two ranks, either refresh mode, T_permit 2, one DQ training, debt within POSTPONE up to 6 cycles after a leveling exit, no MR4, ZQ, pull-in or hold-off       bounded, 32 cycles   abc bmc3
   ``refresh_lev_reach``        leveling harness reaches an entry, an exit with the margin out, an exit whose count ends at POSTPONE, a hold and a refresh of the other rank in a session            ``pdm_refresh``       TREFI 8 to 24, POSTPONE up to 15, two ranks, either refresh mode, T_permit 2, one DQ training, debt within POSTPONE up to 6 cycles after a leveling exit, no MR4, ZQ, pull-in or hold-off  cover, 24 cycles     smtbmc yices
   ``refresh_maint``            MRR after an MR4 due, ZQSTART on a ZQ due, ZQLATCH after a ZQSTART, per rank                                                                                         ``pdm_refresh``       MR4_INTERVAL and ZQ_INTERVAL up to 7, TREFI 2 to 7, two ranks, refresh on or off, no pull-in                                                                                               unbounded (pdr)      abc pdr -l
   ``refresh_maint_reach``      maintenance harness reaches an MRR, ZQSTART and ZQLATCH of each rank                                                                                                 ``pdm_refresh``       MR4_INTERVAL and ZQ_INTERVAL up to 7, TREFI 2 to 7, two ranks, refresh on or off, no pull-in                                                                                               cover, 24 cycles     smtbmc yices
   ``refresh_maint_lev``        no refresh, MRR or ZQ command to a leveling rank, which takes MRW only and enters with no calibration open, no MRR in DQ training                                    ``pdm_refresh``       MR4_INTERVAL and ZQ_INTERVAL up to 7, TREFI 2 to 7, two ranks, refresh on or off, traffic or DQ training with leveling, no pull-in                                                         unbounded (pdr)      abc pdr -l
   ``refresh_maint_lev_reach``  maintenance leveling harness reaches an entry of each rank, a calibration of the other rank in a session and an exit beside it                                       ``pdm_refresh``       MR4_INTERVAL and ZQ_INTERVAL up to 7, TREFI 2 to 7, two ranks, refresh on or off, traffic or DQ training with leveling, no pull-in                                                         cover, 24 cycles     smtbmc yices
   ``ecc_tags``                 ECC cache line pins, fill and victim owned once                                                                                                                      ``pdm_ecc_tags``      16 lines (64 in the design)                                                                                                                                                                unbounded (k 3)      smtbmc bitwuzla
   ``ecc_tags_reach``           ECC tag harness reaches sharing, eviction, flush and a copy owed                                                                                                     ``pdm_ecc_tags``      16 lines (64 in the design)                                                                                                                                                                cover, 12 cycles     smtbmc yices
   ``ecc_tags_copy``            every ECC victim copy owed by a sector write since the line's last one                                                                                               ``pdm_ecc_tags``      16 lines (64 in the design)                                                                                                                                                                unbounded (k 3)      smtbmc yices
   ``ecc_copy``                 ECC victim copies done once, in order, with their line held                                                                                                          ``pdm_ecc_data``      2 copy slots, 16 lines (64 in the design)                                                                                                                                                  unbounded (k 4)      smtbmc yices
   ``ecc_copy_reach``           ECC copy harness reaches three copies in flight                                                                                                                      ``pdm_ecc_data``      2 copy slots, 16 lines (64 in the design)                                                                                                                                                  cover, 24 cycles     smtbmc yices
   ``ecc_victim``               no ECC line write reaches a line in the copy engine                                                                                                                  ``pdm_ecc_data``      16 lines (64 in the design), 2 copy slots, 4 queued writes                                                                                                                                 unbounded (k 4)      smtbmc yices
   ``ecc_victim_reach``         ECC victim harness reaches a write beside a copy and writes held for one                                                                                             ``pdm_ecc_data``      16 lines (64 in the design), 2 copy slots, 4 queued writes                                                                                                                                 cover, 16 cycles     smtbmc yices
   ``ecc_queue``                ECC sector writes never dropped, WR hold ends two cycles after a fill write and lasts at most 2 cycles more than the fill beats on the head's bank, reads forwarded  ``pdm_ecc_data``      4 queued writes, 16 lines (64 in the design)                                                                                                                                               unbounded (k 4)      smtbmc yices
   ``ecc_queue_reach``          ECC queue harness reaches a full queue, a held WR, a hold of the longest length after four fill beats and a forward from the youngest of two                         ``pdm_ecc_data``      4 queued writes, 16 lines (64 in the design)                                                                                                                                               cover, 16 cycles     smtbmc yices
   ``ecc_withdraw``             scheduler withdraws cache WRs and fill RDs of copied lines                                                                                                           ``pdm_sched``         10 entries (2 host, 8 channel), free WR hold per rank                                                                                                                                      unbounded (k 1)      smtbmc yices
   ``ecc_withdraw_reach``       withdrawal harness reaches a withdrawn cache WR and fill RD                                                                                                          ``pdm_sched``         10 entries (2 host, 8 channel), free WR hold per rank                                                                                                                                      cover, 8 cycles      smtbmc yices
   ``rdret_track``              read tracking FIFO neither loses nor duplicates a record                                                                                                             ``pdm_dfi_rdret``     16 records (full depth)                                                                                                                                                                    unbounded (k 3)      smtbmc yices
   ``rdret_reach``              read tracking harness reaches a full and a wrapped FIFO                                                                                                              ``pdm_dfi_rdret``     16 records (full depth)                                                                                                                                                                    cover, 24 cycles     smtbmc yices
   ``lane_window``              write delay of a rank holds while its write data is in flight                                                                                                        ``pdm_dfi_lane``      2 ranks, WL up to 255 (full size)                                                                                                                                                          unbounded (k 4)      smtbmc yices
   ``lane_reach``               lane harness reaches a done after a burst, a waiting window, training                                                                                                ``pdm_dfi_lane``      2 ranks, WL up to 255 (full size)                                                                                                                                                          cover, 24 cycles     smtbmc yices
   ``port_order``               port read bursts of one ID leave R in AR order, whole, with own data                                                                                                 ``pdm_port_rd``       2 IDs, 32 ROB slots, 8 bursts (full size)                                                                                                                                                  bounded, 12 cycles   abc bmc3
   ``port_reach``               port read harness reaches a data pair, channel reorder and overtaking                                                                                                ``pdm_port_rd``       2 IDs, 32 ROB slots, 8 bursts (full size)                                                                                                                                                  cover, 20 cycles     smtbmc yices
   ``port_start``               port reads of one ID start and leave R in AR order, each whole                                                                                                       ``pdm_port_rd``       2 IDs, 32 ROB slots, 8 bursts (full size)                                                                                                                                                  unbounded (k 3)      smtbmc yices
   ``port_start_reach``         port start harness reaches a ready read held behind its ID                                                                                                           ``pdm_port_rd``       2 IDs, 32 ROB slots, 8 bursts (full size)                                                                                                                                                  cover, 20 cycles     smtbmc yices
   ``port_data_bmc``            port R beats carry the marks and beat of the burst they were issued for                                                                                              ``pdm_port_rd``       2 IDs, 32 ROB slots, 8 bursts (full size)                                                                                                                                                  bounded, 13 cycles   abc bmc3
   ``port_data_reach``          port data harness reaches a marked beat of a later line on R                                                                                                         ``pdm_port_rd``       2 IDs, 32 ROB slots, 8 bursts (full size)                                                                                                                                                  cover, 20 cycles     smtbmc yices
   ===========================  ===================================================================================================================================================================  ====================  =========================================================================================================================================================================================  ===================  ===============

The harness asserts that no admission takes an entry that is still held, that
no two entries take one admission, that every command names a held entry
whose final command is still due, that an entry is freed only once and only
after its final command, and that no two held entries own one merge line.
The final command is the RD of a read or a fill and the WR of every other
kind, except for a scrub that a clean merge report ends. Together these give
a final command at most once per admission and none missing at a free. That
every entry reaches its final command at all is the starvation bound, which
is not proven. The starvation harness counts, for every entry, the counted
cycles from its admission to its final command. It proves unbounded, by
k-induction, that a held entry's countdown never exceeds SCHED_STARVE, that
an entry is urgent once it has waited SCHED_STARVE counted cycles, and that
an older held entry's countdown never exceeds a younger one's, and that
every blocker is a held entry older than the entry it blocks, which are
steps 1 and 2 of the bound. Its assertion of the bound itself
(``a_sched_starve``, 691 counted cycles at the harness's figures) is left
out of the proof (``CHECK_BOUND`` 0), because neither ``abc pdr`` nor
``abc bmc3`` decided it within the time-out. A cover run does not check
assertions, so ``make formal`` does not check it at all.

The head harness (``sched_head``) wraps the starvation harness and proves
the first part of step 3. It writes the head as the scheduler description
defines it, the oldest urgent entry that is held, past stage B, unblocked,
copied and in its RD phase or in its WR phase with every beat in, and
asserts that the pick stage's head equals it one cycle late and names at
most one entry (``a_sched_head_def``). From the head's third cycle as head,
no command of another entry is accepted to the head's rank and bank
(``a_sched_head_bank``), and every accepted column command has the head's
direction (``a_sched_head_dir``). A refresh PRE on the scheduler port names
no entry and is not counted as another entry's command. The third cycle is
needed because a command reaches the PHY two cycles after its candidate is
formed, and with the masks required from the second cycle the induction
step fails. For the head-time part of step 4, no entry is head two cycles
after its final command (``a_sched_head_final``), and the next urgent entry
that can issue takes over by ``a_sched_head_def``. A strengthening
assertion (``a_sched_head_addr``) keeps every entry's address to the rank,
bank bit, row bit and column bit that the environment drives.

The head harness also proves the pick rules that step 3 rests on. While an
entry is head, stage 1 forms no candidate of another entry for the head's
bank (``a_sched_head_mask``). A head in its third cycle that stays head and is not held by refresh forms the
candidate of the command it needs (RD or WR on a hit, ACT on a closed bank,
PRE on a miss) in every cycle in which that command's permit is up and no
command accepted in that cycle or the one before masks its bank, its rank
or, for a column command, the data bus (``a_sched_head_col_cand``,
``a_sched_head_act_cand``, ``a_sched_head_pre_cand``). A head candidate
that survives the late masks of stage 2 wins it, unless a refresh PRE or a
row command of an older urgent entry is in stage 2 (``a_sched_head_win``).
The cover run reaches a refresh command in the slot of a waiting
head, a head command withdrawn by a column hold, the premise of each of
these rules, a head with another active entry of its bank, and a head step
of 4 counted cycles, a third of its bound.

The step proof (``sched_head_step``) shows the time of each step of step 3.
It counts the counted cycles from the first cycle in which the head, in its
third cycle as head, has the permit of the command it needs, and asserts
that the command is accepted within 12 (``a_sched_head_step``, ``STEP`` of
``2 (T_X + LOOP)`` with the harness parameters ``T_X`` 2 and ``LOOP`` 4).
The count ends at that accept and in every cycle that the bound charges to
another step: a refresh hold of the head's bank or rank, a
refresh command in the slot, a pick withdrawn because refresh claimed its
bank or rank after it was made, a column hold that withdraws the head's
command, a command of an older urgent entry and an uncounted cycle. The
proof keeps every other assertion of the head and starvation harnesses as
strengthening and passes by k-induction at depth 11, with the held head
command of the scheduler. Its assumptions on timing are exactly the permit
contract at one spacing for every rule. It drops the starvation harness's
limits on refresh holds, on merge, fill and copy completions and on column
holds (``LIMITS`` 0), because every cycle they govern ends its count. On the
scheduler before the held head command, the same run without those limits
was stopped undecided after six minutes in the last induction step, and only
the run with them passed. An induction at depth 11 without the refresh withdrawal among the
ends failed on a state in which two older urgent entries took stage 2 in
turn while their rank's hold rose and fell under them. In the environment
of the starvation harness a hold rises once per round, so such picks are
bounded by the refresh count. A first bounded run with a step bound of 6
failed in step 15 on a head whose ACT was masked by an ACT of another bank
already in the loop, and one with a bound of 7 failed in step 16, which is
how the bound of 12 was chosen. A bounded run of the bound of 12, on the
scheduler before the held head command, passed 25 steps (0 to 24).

The permits of the scheduler harnesses are free inputs under the permit
contract (``pdm_formal_permit``), which ``timing`` proves on the timing
engine. For each bank and each of ACT, PRE and the column commands, a count
starts from zero two cycles after every accepted command that clears the
permit. An ACT permit is cleared by a PRE of its bank and by every ACT, REFPB,
PREA, REFAB, MRW, MRR, ZQLATCH, OSC_START and OSC_STOP of its rank, a PRE
permit by an ACT, RD, WR or PRE of its bank and by the rank-wide commands, and
a column permit by an ACT or PRE of its bank, by every RD, WR, MRR, RDDQ_CAL,
RD_FIFO and WR_FIFO of the channel and by the rank-wide commands. An MPC is
classed by its operation on ``dfi_acc_mrf`` as the interface specification
times it. RDDQ_CAL and RD_FIFO count as a RD and WR_FIFO as a WR, all three
without a bank, OSC_START and OSC_STOP count as an MRW of the rank, and an MPC
of any other operation clears nothing. The contract asserts that the permit is
up once the count reaches the load value of the longest rule that holds it
back (with DERATE added to the derated rules) and the bank state allows it
(``a_permit_act_rise`` and its twins for PRE, RD and WR), that it is never up
before the count reaches the load value of the shortest rule or in the wrong
bank state (``a_permit_act_floor`` and twins), and that it falls only when the
count is zero, two cycles after a clearing command (``a_permit_act_hold`` and
twins). The timing harness loads the registers in the cycle after reset,
accepts no command in that cycle or the next, has no later load or
initialization, and checks the contract on bank 0 of each rank against
commands of every kind to every bank. The MPC operation and the rank of the
MPC permits (``fsw_dqt_rank``) are free inputs, so MPC commands of every
operation come at any time, also while banks of their rank are open, which the
interface specification allows only for OSC_START and OSC_STOP. No command is
restricted for the MPC rules. The harness also proves the MPC permits
(``tim_mpc_rd_ready`` and ``tim_mpc_wr_ready``) of the rank under training. A
count per rank starts from zero two cycles after every RD, WR, MRR, RDDQ_CAL,
RD_FIFO and WR_FIFO of the channel and every REFAB, MRW, MRR, ZQLATCH,
OSC_START and OSC_STOP of the rank. While every bank of the rank is closed,
both MPC permits are up once the count reaches the load value of the longest
of tCCD, tRTRS, tRTW, tWTR, tWTRR and the rank-wide rules, and neither is up
before the shortest of them or with a bank of the rank open
(``a_timing_mpc_rd_rise``, ``_floor`` and ``_hold`` and their WR twins). A
permit falls only two cycles after such a command, when a bank of the rank
opens, or when ``fsw_dqt_rank`` names the other rank. Their twins in the bound
checker are the exact model's assertions (``a_mpc_rd_ready_exact`` and
``a_mpc_wr_ready_exact``), which fix both permits in every cycle. The
scheduler harnesses accept no MPC, so the operation is tied off there. Before
the MPC operation was part of the contract, the base case failed at step 6 on
an OSC_STOP accepted in step 4. The engine holds every ACT of the rank for
tMRD after an OSC_STOP, as after an MRW, so the ACT permit of bank 0 fell
without a clearing command. The harness's strengthening assertions tie the
engine's register copy and load values to the loaded registers and bound every
counter by its own rule (``a_timing_copy``, ``a_timing_load``,
``a_timing_value``, ``a_timing_bank_cnt``, ``a_timing_rank_cnt``,
``a_timing_rtw_cnt``, ``a_timing_since``), and the proof passes by k-induction
at depth 10. Without the value and start lemmas the induction failed on states
in which the harness's register copy lay above the loaded range or the
counters ran before the first command. In the bound checker the twins take the
longest and shortest rule from the checker's own register copy, and a load or
an initialization starts every count again.

The refresh harness (``refresh``) follows the forced refresh commands of
each rank, the REFPB and REFAB that the engine presents as urgent and the
arbiter takes ahead of the scheduler. A credit counter spends one at each
such accept and returns one at each tick, and the proof asserts that a
forced command never finds POSTPONE - URGENT + 1 credits spent
(``a_refresh_forced_count``). The strengthening assertion
(``a_refresh_forced_credit``) adds to the spent credits the rank's debt above
URGENT, plus one. Both hold only while the rank's debt has stayed within
POSTPONE, which the harness does not assume but checks as the condition of
both assertions. ``abc pdr`` proves both. Under a pull-in every refresh is
urgent whatever the debt, so the checker twin leaves out the commands picked
in a pull-in, which the harness leaves off. The same harness proves the
yield to a waiting head: from the second cycle of a wait of the head on a
rank, the rank holds no bank unless its debt forced refresh in the cycle
before (``a_refresh_yield_block``), in one wait at most one REFPB or
REFAB of the rank that is not forced is accepted
(``a_refresh_yield_once``), and none from the fourth cycle of the wait on
(``a_refresh_yield_late``). The cover run reaches that one command in the
second cycle of a wait. The head signals are free, and both refresh
modes are covered because TREFI.ALL_BANK is free at the set-point load.

The ECC tag harness counts the users of each line from admissions and
unpins and asserts the pin counts, the pending fill and its owning entry, unique tags, and a victim
with no users, no pending fill and no queued sector write. For the copy
count of the starvation bound it also keeps one flag per line that a sector
write sets and the line's write-back, eviction or invalidation clears, and
asserts that every write-back finds its victim's flag set
(``a_tags_copy_owed``), with the flag equal to the line's dirty sectors as
strengthening (``a_tags_owed_dirty``). These two run alone in
``ecc_tags_copy``, because with them the induction of the other tag
assertions did not end within seven minutes, and ``ecc_tags`` leaves them
out. The copy harness
asserts that every victim copy gives four beats with its merge line and
sectors and one done naming its entry, in the order of the write-backs, and
that its line is in ``ecc_copy_lines`` from the cycle after its start until
its last beat is read.

The lane harness (``lane_window``) follows one WR to a rank, chosen freely,
from its accept until its last beat, WL + 4 cycles later with WL at least 2,
and asserts that the rank's write delay holds over that time unless the
trainer drives the rank (``a_delay_still_in_flight``). WR accepts are free in
every cycle, so the proof does not rest on the holds of ``pdm_dfi``. It also
asserts that each done pulse answers a request and shows the requested
delay, and that a request holds WRs to its rank. The strengthening
assertions tie the rank's burst count to the age of the watched WR and each
port to its loaded delay. The cover run reaches a done two cycles after a
watched burst, a window that waits for a burst, and a done while the other
rank is trained. ``abc pdr`` left the property undecided at five minutes
before the strengthening was added, and k-induction at depth 4 with it
proves it.

The victim harness (``ecc_victim``) proves that no write reaches an ECC line
while its victim copy is in the engine. Three events write the storage of a
line in ``pdm_ecc_data``. A fill beat writes its invalid sectors, a sector
write of a host write or a scrub (the check bytes of ``pdm_dfi_check``, one
cycle after its WR is accepted) goes straight to its bank, and a sector write
that meets a fill beat or an older queued write on its bank is drained later
from the sector-write queue. A copy is in the engine from the cycle after its
start, in the active or the waiting slot, until the cycle in which its last
beat is read. The harness asserts for each of the three sources, and at both
bank write ports, that no write names a line in the engine. In the start
cycle of a copy no fill beat or direct sector write names its line. A queued
write can still drain to the line in that cycle, and the bank takes it before
the first copy read. The strengthening assertions show that the registered
``ecc_copy_lines`` names exactly the lines in the engine, which is the
register stage the withdrawal in the scheduler relies on, and that no write
in flight, no queued write and no issued fill names one of them. The harness
also proves the sector-write queue assumption of the tag harness
(``a_victim_queue_pinned``).

The queue harness (``ecc_queue``) drives ``pdm_ecc_data`` with free fill
beats, reads and WR requests, and accepts a WR only while ``ecc_wr_hold`` is
low, as ``pdm_dfi`` does. It proves that no sector write meets a full queue
(``a_queue_no_overflow``), that the hold is low after two cycles without a
fill write (``a_queue_hold_bound``), and that a read of one sector, chosen
freely, returns the last value that a sector write or a fill beat gave it
(``a_queue_forward``). A sector write counts as newer than a fill beat of the
same cycle. The harness assumes, as the tags ensure, that no fill beat writes
a sector whose sector write is still queued. The strengthening ties the hold
to the queue level and the youngest queued entry of the watched sector, or
else its bank word, to the last value. The deliberate test bugs listed in the
following table were applied by hand to copies of the tree.

.. table:: Deliberate test bugs of the queue proof

   ==========================================  ==============================================
   Test bug                                    Result
   ==========================================  ==============================================
   hold raised one entry later (at four)       induction fails ``a_queue_hold_level``, and
                                               with that strengthening removed a bounded run
                                               fails ``a_queue_no_overflow`` in step 6
   forwarding from the queue turned off        induction fails ``a_queue_forward``, and a
                                               bounded run fails it in step 4
   forwarding from the oldest matching entry   induction fails ``a_queue_forward``, and a
                                               bounded run fails it in step 5
   ==========================================  ==============================================

The withdrawal harness (``ecc_withdraw``) proves at full size that the
scheduler never presents a cache WR or a fill RD of a line in
``ecc_copy_lines``, nor a cache RD while a copy reads the banks. Two links
between the proofs are not proven. Every presented WR must belong to an entry
that holds its own pin of the line, and ``pdm_dfi`` must deliver the accepted
WR in the next cycle and the fill beats after their RD. The bound ECC checker
checks the first link and the WR part of the second in simulation.

The following deliberate test bugs were applied by hand to copies of the
tree outside ``make formal`` and ``make mutants``, to show that the proofs
can fail.

.. table:: Deliberate test bugs of the victim and withdrawal proofs

   ==========================================  ================  ==============================================
   Test bug                                    Proof             Result
   ==========================================  ================  ==============================================
   ``ecc_copy_lines`` one cycle late           ``ecc_victim``    base case fails ``a_victim_lines_exact`` in
   (registered from the present slots)                           step 2, and with the strengthening removed a
                                                                 bounded run fails ``a_victim_no_sector_write``
                                                                 and ``a_victim_bank0`` in step 3
   line of the waiting copy left out of        ``ecc_victim``    base case fails ``a_victim_lines_exact`` in
   ``ecc_copy_lines``                                            step 3, and with the strengthening removed a
                                                                 bounded run fails ``a_victim_no_sector_write``
                                                                 in step 4. The top-level case
                                                                 ``ecc_random_traffic`` stops on the checker
                                                                 twin ``a_copy_lines_exact`` in channel 1.
   cache WR term left out of the withdrawal    ``ecc_withdraw``  induction fails ``a_withdraw_wr`` (status
                                                                 UNKNOWN), because one step from reset presents
                                                                 no WR
   ==========================================  ================  ==============================================

The port harness follows a pair of reads of one ID, A and then B, chosen by
the host through their QoS marks, and a read C of the other ID taken after
A. It counts the open reads of each ID, so it knows how many reads of the ID
of A must end on R before A, and the same for B. The order proof
(``port_order``) asserts that every R beat has an open read of its ID, that
the beats of A come exactly in the place of A, run with no beat of another
read between them and end with RLAST on the length of A, that the same holds
for B, that a data beat carries the mark of A or B exactly when it is a beat
of A or B, and that no beat of B leaves before the last beat of A. The marks
catch a read that took the place of another read of equal length. DECERR
beats carry zero data and are checked by place and length only. The proof
runs from reset with ``abc bmc3`` and is bounded at 12 cycles, because each
further frame takes minutes with every engine tried (smtbmc yices and
bitwuzla, abc bmc3 and abc pdr). The cover run reaches the first pair with
channel data in step 14, past the bound, so the bound does not cover a data
pair on R.

The start proof (``port_start``) is unbounded. It follows A and B through
the AR FIFO, the burst table, the R engine and the R output queue (the
pipeline register and the output FIFO) and asserts that the R engine never
starts or issues a beat of B before it has finished A, that it issues exactly
ARLEN + 1 beats for each, that the last beat of A reaches R with RLAST and
the ID of A, and that the first beat of B leaves R only after the last beat
of A. Its strengthening assertions tie A and B to their FIFO entries, their
burst table entries, the dependence bit of B on A, the R engine state and
their places in the output queue. It does not follow the line lists or the
ROB data, and it identifies beats by their place rather than by a mark.

The data harness (``pdm_formal_port_data.sby``, define ``PDM_FORMAL_DATA``)
follows the data instead. The marks of every read are free. They are kept
with each AR FIFO entry and each burst table entry, and every line taken for
a burst notes the burst as owner and the line's place in the burst. The
property (``a_r_own_data``) is that every R beat with data carries the marks
of the burst for which the R engine issued it and the number of the beat it
read. With the start proof, which shows that the beats issued for a burst
leave R whole and in AR order, this is the data part of the order property.
The beat number is the one the R engine reads (address bits 5 and 4), so the
beat address sequence is not checked by this harness. The strengthening
assertions tie the line lists (head, tail, links and places, with no two
held slots in one place of a burst), the slot states, the line requests,
the channel model, the ROB words, the read pipeline and the output queue to
the owners. They also check the lines each burst has split and taken off
its line list against the number of lines it covers, each line of a WRAP
window once, and the held slots against the sum of the list counts and the
slot that a WRAP burst keeps off its list for the beats that come back to
its first line, so that no slot outlives its burst. This proof is not part of ``make formal`` yet, as
described under "Not proven". Its bounded run (``port_data_bmc``) removes
the strengthening assertions and checks only the property from reset. It
ends at step 12, the first step in which the ROB faults below fail, so it
covers the data of the first beats to reach R. The data cover run reaches a
marked beat of the second line of a burst on R in step 13, one step past the
bound, so the bounded run covers no beat read through a line link and no
second burst of an ID. A run of the same property to depth 14 with smtbmc
bitwuzla passed in 345 s, which covers step 13, but it would be the longest
proof of ``make formal`` by 100 s and is not in the table.

The order cover run reaches A and B ending on R with channel data and
different lengths in step 14, also with a beat of B back from a channel
while a line of A was still due, and C ending on R while A still waits in
step 16. These are separate traces, because a single trace with C between
A and B was not reached up to step 17 in a trial run of three and a half
minutes. The
start cover run reaches B starting after A with its first line back while A
was still open in step 12, and the first beat of B leaving R in step 14. The whole
``make formal`` took 3 min 43 s in the continuous integration run at commit
37d5f81, before the timing, refresh and head step proofs were added.

Planted faults
--------------

To show that each proof can fail, at least one deliberate test bug per
harness was planted in a copy of the tree outside the repository and run
once. None of these is in the product. Each made ``make formal`` fail at the
assertion named in the table. Where it failed as unknown, the basecase passed
at the induction depth and the induction step failed, so a bounded run of the
same harness from reset (depth 12, 16 for the tag harness and 24 for the copy
harness) was added, and it found a real trace. The first assertion to fail in
that trace can be a strengthening assertion rather than the property itself.
The faults were run on the RTL of commit 8a11213, except the port faults,
which were run on the RTL of ec30fc3 with the port harnesses of 955b388.
The port data faults were run on the RTL of 20739fc with the data harness
of 98cce25, at depth 14. The order run and the port data run are
themselves bounded runs from reset. The two scheduler faults
were run again on the RTL of 98da86c, after the scheduler changes, with the
same results and steps. The other faults were not repeated, because their
units did not change. The three starvation faults were run on the RTL of
ec30fc3, with a bounded run of depth 16. The head faults were run on the RTL
of 0d32860, the first four with the head harness of df5c537 and the last
with the harness that adds ``a_sched_head_final``, with a bounded run of
depth 16, or 24 for the fault that no run caught. The last head fault is
caught by ``a_sched_head_def`` before ``a_sched_head_final``, which follows
from it. The last three head faults were run on the RTL of 20739fc with the
head harness of 7f66a00, or for the bank mask fault with the harness that
adds ``a_sched_head_mask``, and with a bounded run by ``abc bmc3`` that
keeps only the assertion named in the last column. For the PRE fault a
bounded run that keeps only ``a_sched_head_progress`` fails too. For the
stage 2 fault the same run was stopped undecided at step 31 after eight
minutes, so the progress assertion alone is not shown to catch it. That
progress assertion has since been replaced by ``a_sched_head_step``. The
faults of the timing, refresh and head step proofs were run on copies of
this tree, the timing fault before the merge of the held head command
(a4084a9), which left ``pdm_timing`` as it was, and the others after it,
with a bounded run by smtbmc yices that keeps only the named assertion (for
the timing fault, the property without its strengthening assertions). For the stage 2 fault this run passed
20 steps, so the step assertion alone is not shown to catch it either. The
two faults of the forced count were left undecided by ``abc pdr`` after three
and six minutes. With a forced level one below URGENT, by the argument of
the scheduler description, no assertion breaks at the harness sizes. With a
REFPB that leaves the debt as it was, read from the design and not from a
trace, the REFAB fallback still pays the debt, and the debt reaches
POSTPONE, where the count stops being checked, before the spent credits can
reach POSTPONE - URGENT + 1. The count proof is therefore loose against
faults that only slow the paydown.
They are listed in the following table.

.. table:: Deliberate test bugs of the formal harnesses

   ===================  ==========================================  ======================  ===========================
   Proof                Deliberate test bug                         ``make formal``         Bounded run from reset
   ===================  ==========================================  ======================  ===========================
   ``sched_noloss``     entry allocation ignores held entries       FAIL (unknown) at       fails in step 5 at
                        (``pdm_sched_adm``)                         a_sched_adm_free        a_sched_chan_used
   ``sched_noloss``     stage 2 of the pick drops its late bank     FAIL (unknown) at       fails in step 8 at
                        and rank kills (``pdm_sched_pick``)         a_sched_cmd_held        a_sched_cmd_held
   ``sched_starve``     countdowns of write entries stop            FAIL (unknown) at       fails in step 5 at
                        (``pdm_sched``)                             a_sched_starve_urgent   a_sched_starve_urgent
   ``sched_starve``     host entries load half of SCHED_STARVE      FAIL (fail) at          fails in step 4 at
                        (``pdm_sched``)                             a_sched_starve_older    a_sched_starve_older
   ``sched_starve``     line older than its own fill in the age     FAIL (unknown) at       fails in step 5 at
                        matrix (``pdm_sched``)                      a_sched_starve_blocker  a_sched_starve_blocker
   ``ecc_tags``         victim choice ignores pin counts            FAIL (unknown) at       fails in step 5 at
                        (``pdm_ecc_tags``)                          a_tags_victim_free      a_tags_victim_free
   ``ecc_copy``         waiting copy's line left out of             FAIL (fail) at          fails in step 3 at
                        ``ecc_copy_lines`` (``pdm_ecc_data``)       a_copy_line_held        a_copy_line_held
   ``ecc_copy``         a copy arriving as the waiting one moves    FAIL (unknown) at       fails in step 6 at
                        up is dropped (``pdm_ecc_data``)            a_copy_wait_entry       a_copy_wait_entry
   ``rdret_track``      tracking FIFO pops at beat 2                FAIL (unknown) at       fails in step 6 at
                        (``pdm_dfi_rdret``)                         a_track_count           a_track_count
   ``port_order``       R start ignores older open bursts of the    FAIL (fail) at          the proof is the bounded
                        same ID (``pdm_port_rd``)                   a_a_last                run, step 9
   ``port_start``       the same fault                              FAIL (unknown) at       fails in step 6 at
                                                                    a_start_b_after_a       a_start_b_after_a
   ``port_start``       the R output credit admits a fifth beat     FAIL (unknown) at       fails in step 9 at
                        (``pdm_port_rob``)                          a_out_room              a_out_room
   ``port_data_bmc``    the ROB read takes the neighbouring slot    FAIL (fail) at          the proof is the bounded
                        of its line (``pdm_port_rob``)              a_r_own_data            run, step 12
   ``port_data_bmc``    the ROB read swaps beats 0 and 1 of a       FAIL (fail) at          the proof is the bounded
                        line (``pdm_port_rob``)                     a_r_own_data            run, step 12
   ``sched_head``       stage 1 drops the head's bank mask          FAIL (unknown) at       passes 24 steps, not
                        (``pdm_sched_pick``)                        a_sched_head_bank       caught
   ``sched_head``       stage 1 drops the head's bank mask and the  FAIL (unknown) at       fails in step 12 at
                        head's PRE waits for hits like any other    a_sched_head_bank       a_sched_head_bank
                        (``pdm_sched_pick``)
   ``sched_head``       the bus direction ignores the urgent        FAIL (unknown) at       fails in step 12 at
                        entries (``pdm_sched_pick``)                a_sched_head_dir        a_sched_head_dir
   ``sched_head``       the head is chosen among entries that can   FAIL (unknown) at       fails in step 6 at
                        only open rows (``pdm_sched_pick``)         a_sched_head_def        a_sched_head_def
   ``sched_head``       the head is kept while it stays urgent and  FAIL (unknown) at       fails in step 14 at
                        no entry can take over                      a_sched_head_def        a_sched_head_def
                        (``pdm_sched_pick``)
   ``sched_head``       stage 2 puts urgent candidates in the       FAIL (unknown) at       fails in step 7 at
                        classes of their QoS (``pdm_sched_pick``)   a_sched_head_win        a_sched_head_win
   ``sched_head``       the head's PRE waits for hits like any      FAIL (unknown) at       fails in step 10 at
                        other (``pdm_sched_pick``)                  a_sched_head_pre_cand   a_sched_head_pre_cand, and
                                                                                            in step 31 at the earlier
                                                                                            progress assertion
   ``sched_head``       stage 1 drops the head's bank mask          FAIL (unknown) at       fails in step 6 at
                        (``pdm_sched_pick``)                        a_sched_head_mask       a_sched_head_mask
   ``timing``           every count loaded with its rule less 3,    FAIL (fail) at          fails in step 6 at
                        not 4 (``pdm_timing``)                      a_timing_load           a_permit_pre_rise
   ``refresh``          the rank yields only while it owes no       FAIL (fail) at          no bounded run, ``abc
                        refresh (``pdm_refresh_rank``)              a_refresh_yield_block   pdr`` gives a trace of
                                                                                            8 steps
   ``refresh``          an accepted REFPB leaves the debt as it     undecided, stopped      not run
                        was (``pdm_refresh_rank``)                  after 6 minutes
   ``refresh``          refresh is forced from one below URGENT     undecided, stopped      not run
                        (``pdm_refresh_rank``)                      after 3 minutes
   ``sched_head_step``  urgent candidates of low QoS take their     FAIL (fail) at          passes 20 steps, not
                        QoS class in stage 2 (``pdm_sched_pick``)   a_sched_head_win        caught
   ===================  ==========================================  ======================  ===========================

Not proven
----------

The following properties have no proof yet.

* The starvation bound of the scheduler description (section "Urgency and
  starvation bound") as a whole. Its links and their proofs are listed in
  the scheduler description (section "Proofs of the bound"). Proven
  unbounded at small sizes are steps 1 and 2, the head's bank, direction,
  candidate, stage 2 win and hand-over, the head step of 12 counted cycles,
  the timing permit contract, the forced refresh count of a rank (while its
  debt stays within POSTPONE) and the refresh yield to a waiting head. Not
  proven are the debt limit of POSTPONE itself, the refresh delays ``R_f``,
  ``R_c`` and ``U``, the all-bank burst figures ``W_ab`` and ``P_ab``, the MRR
  and ZQ rate ``V``, the merge, fill and copy latencies, the copy count
  ``P``, the PHY accept and the composition of step 10. The head step proof
  assumes that refresh commands come only for a held bank or an urgent rank
  and that the PHY accepts every other command, which are checked in
  simulation only (``a_refpb_blocked``, ``a_refab_blocked``) or read from
  ``pdm_dfi``. The bound is checked in simulation by
  ``a_starve_bound`` in every bench that binds the scheduler checker and
  exercised in the scheduler unit bench. The checker takes the service term
  in the unit bench's form (one PRE and one ACT per entry, and no ``F``,
  ``Q``, ``U`` or tPBR2PBR) at the slowest timing a bench loads, every
  register at twice its 3200 MT/s value plus one with DERATE 3, and a merge
  latency of 14, which gives 960 cycles per entry (checker parameter
  ``STARVE_SERVICE``). A testbench can load the full bound ``B`` of the
  running set point into the checker's ``starve_full``, which then replaces
  that form. The scheduler unit bench loads ``B`` of its registers from
  ``dv/tb/pdm_tb/bound.py``, and its Python check keeps the smaller form.
  Entries admitted before a change of SCHED_STARVE are left out of the
  check. The harness ``pdm_formal_sched_starve`` asserts the
  bound (``a_sched_starve``) at small figures, where it is 691 counted
  cycles. In runs outside ``make formal`` at the earlier figure of 499,
  ``abc pdr`` left it undecided after four to five minutes, ``abc bmc3``
  slowed to minutes per frame past 65 to 100 cycles, and waits of 29 counted
  cycles were reachable even with three entries, every figure at 1 and
  SCHED_STARVE 0, so neither an unbounded nor a bounded proof fits the
  time-out. The checker twin of the head step (``a_head_step``) takes
  ``2 (T_x + L)`` with the longest spacing one scheduler command places on
  another's permit at the slowest bench timing (tFAW of 33 cycles), 74
  cycles, and ends its count at every change of a refresh hold and at every
  column hold, which is coarser than the harness. With every spacing
  at 2 cycles, the head's bank mask of stage 1 is not needed for
  ``a_sched_head_bank`` in the states a bounded run of 24 cycles reaches
  (see the deliberate test bugs), likely because another entry's candidate
  for the head's bank then waits for the same permits as the head.
* The data of port read beats without a bound. The order of the bursts of
  one ID from AR to R, their beat counts and their RLAST are proven
  unbounded (``port_start``). The data harness has strengthening
  assertions for the line lists, the slot states, the line requests, the
  channel model, the ROB words and the output queue, but its unbounded run
  (``pdm_formal_port_data.sby``) is not part of ``make formal``. Three
  1-induction counterexamples were removed (two harness errors and an output
  FIFO count of 7, now excluded by ``a_out_room``), and the next 1-induction
  step with smtbmc yices was still undecided after 24 minutes on a shared
  machine, so it is neither proven nor refuted. The bounded data run ends at
  step 12, before the first beat of a second line reaches R (step 13 in the
  data cover run), and the order run at step 12, before the order harness's
  first data pair (step 14), so no proof in ``make formal`` checks the data
  of a beat read through a line link or of a second burst of an ID. The
  depth 14 data run outside ``make formal`` covers the first beat read
  through a line link.
  A fault that writes a line link behind the tail of an empty list needs
  such a burst and was not run to an answer in formal. On copies of the tree
  the port unit bench (case ``raw_mixed``) fails ``a_read_own_line`` with
  that fault and ``a_r_own_data`` with each of the two ROB faults. The bench checkers
  (``a_r_own_data``, ``a_read_own_line`` and ``a_retire_no_lines``) and the
  scoreboards check the data in simulation.
* That no fill, sector write or queued drain reaches a line while its copy
  is in the engine. This needs the tag unit, the data unit and the
  scheduler's withdrawal together, and it is asserted in simulation only
  (``a_copy_no_fill``, ``a_copy_no_sector_write``, ``a_copy_no_drain``).

Runs outside CI
===============

Synthesis with slow-corner timing (``make synth``), the unit layouts
(``make pnr``), the netlist simulation (``make netsim``), the switch stress
(``make stress``) and the Murphi models (``make model``) run outside CI,
because of their tools and run time. Their figures are given with the
block's measured results, each with the commit it ran on.

Starvation bound
================

Figure of the bound
-------------------

Every line must issue its final command within ``B + n X`` counted cycles of
its admission, where ``n`` is the number of quiesces that begin while it
waits (scheduler description, section "Urgency and starvation bound"). The
testbench computes ``B`` and ``X`` of both refresh modes from the terms tables
of that section with its own function (``dv/tb/pdm_tb/starve.py``), at the
registers of the running set point, the quarter refresh rate, two ranks and
derating counted throughout. No figure is taken from the design. The pytest
cases ``test_starvation_figure_tabled`` and ``test_starvation_figure_agrees``
of ``dv/unit/sched/test_sched.py`` require that the function gives all 20
figures of the table of the test configuration in that section, and the same
``B`` and ``X`` as the bound helper (``dv/tb/pdm_tb/bound.py``) at every set
point, in both modes, at five choices of SCHED_STARVE, POSTPONE and URGENT,
and at the bench's own register sets. A case whose set point has no finite
figure fails.

Scheduler unit cases
--------------------

The unit cases run with two ranks at the quarter rate and ``ref_derate``
high, in the refresh mode of the set point (per-bank at SP0, all-bank at SP1
to SP3). The testbench stands in for the refresh engine of both ranks as the
interface specification describes it (section "Refresh"). The debt of each
rank ticks once per TREFI / 4 cycles and ``ref_urgent`` is raised at URGENT.
Per-bank refresh takes every bank once per round, holds one bank in
``ref_block`` from a debt of one and a second above URGENT, and holds every
bank for a REFAB within four of POSTPONE. All-bank refresh holds every bank
from URGENT and issues REFABs until the debt is below eight. A pull-in of
either mode holds every bank and issues REFABs down to a debt of -8. Refresh
that the debt does not force holds no bank of the rank of an urgent line and is
offered only in a cycle without a scheduler command. Each round is ordered so
that the bank of the oldest urgent line is refreshed second. MR4 reads and ZQ
calibrations of both ranks come as often as their set point's intervals
allow, also only in cycles without a scheduler command. A command that the
debt does not force is dropped when the scheduler presents a command in the
cycle after it was offered, but it can still take the slot of a command
presented in the cycle it is driven, which is harsher than the assumptions of
the bound.

A line's wait is counted from its admission to its final command over the
cycles with ``fsw_traffic_en`` high, and the two cycles after each rise of the
enable are counted as well, which makes the check stricter. Each case also
loads the bound checker's ``starve_full`` with its own ``B`` plus ``X`` for
every quiesce begun, so ``a_starve_bound`` checks the same figure in every
cycle. The cases are listed in the following table.

.. table:: Starvation cases of the scheduler bench

   ============================  ===========================================================
   Case                          Stimulus
   ============================  ===========================================================
   starve_sp1_row_misses,        row misses on every bank of both ranks (READ, WRITE and RMW
   starve_sp2_row_misses,        in 2 to 2 to 1), the debt of both ranks starting at URGENT
   starve_sp3_row_misses         (48, POSTPONE 56), SCHED_STARVE = 64, 12,000 cycles and a
                                 drain
   starve_sp3_training_catch_up  the same traffic at SP3 with SCHED_STARVE = 16 and two
                                 training sessions: refresh pulled in to -8, held off until
                                 quiet, traffic stopped and both ranks closed by PREA, and
                                 the session ended once the debt reached 51 and then 53
                                 with the queued lines urgent, so that the catch-up is
                                 forced and reaches the head's bank
   starve_sp0_training_catch_up  the same at SP0 with per-bank refresh and URGENT 0, so
                                 that the catch-up after each session is more than
                                 POSTPONE - URGENT + 1 forced PRE and REFPB pairs per rank
   dr19_held_head                an urgent line's ACT to rank 0 bank 2 at the SP0 figures,
                                 with the slot taken in each cycle of a chain of one to
                                 three stolen commands (REFPB to bank 5 or bank 2, MRW and
                                 MRR of either rank) placed from three cycles before to
                                 three after the ACT's first presentation, the REFPB with
                                 and without ``ref_urgent`` of rank 0, 168 trials
   ============================  ===========================================================

The catch-up cases require an urgent line queued at the end of each session
(23 or 24 of the 24 queued in the runs), forced refreshes of at least the debt
above URGENT in the 3,000 cycles after it, a refresh of the head's bank in each
catch-up and eight in all. The spacing model and the bound timing checker check every
accepted command of ``dr19_held_head``, so an ACT accepted inside tRRD of a
stolen REFPB, or inside tMRD or tMRR, fails it. The case also requires, for
every chain without a REFPB of bank 2, a trial in which a presented ACT lost
its slot to the chain. An ACT to a bank that enters ``ref_block`` is
withdrawn, so the chain of a REFPB to bank 2 never meets it presented. Its
MRWs are not those of a quiesce and its MRRs take presented slots, both
outside the assumptions of the bound, so its wait check is stricter than the
bound requires.

Top-level cases
---------------

``starve_row_misses_sp3_hot`` and ``starve_row_misses_sp0_hot`` boot at SP3
and SP0 in the refresh mode of the test configuration, set both ranks of both
channels hot (MR4 at RATE_HOT, the quarter rate with derating) and wait until
every rank reads it. Port ``p`` then writes single lines to banks ``p`` and
``p + 4`` of both ranks on both channels, each to a row its bank has not
held, for 20,000 cycles at SP3 and 40,000 at SP0. REF_CFG and SCHED_STARVE
keep their reset values. Each port keeps at most 10 writes in flight, so a
channel never holds more lines than its 24 host entries. The case requires the
refresh mode of the set point on the PHY command ports, REFABs and no REFPB at
SP3 and REFPBs at SP0. In the runs of the results below both channels issued
1,759 REFABs at SP3 and 3,416 REFPBs at SP0 from the start of the streams
to the end of the meter.

The testbench sees only the ports. It takes a line's admission as the cycle
of its AW handshake and its final command as the WR on the PHY command port
whose rank, bank and column match the line and whose row is that of the last
ACT to the bank. A line is admitted no earlier than its AW, so the measured
wait also holds the port and arbiter latency and the wait for its W beats,
which makes the check stricter. The only slack allowed is the one cycle of the
command path from the accept to the PHY port, so a line fails when its wait
exceeds the tabled ``B`` plus one. The case also requires the testbench's own
figure to equal the tabled one. Every written line must be matched by exactly
one WR, and a sample of 256 lines is read back and checked by the transaction
model. The device model checks every spacing rule, which covers DR-19 at the
top level.

The table is computed with ``M`` of 14 cycles. At the top level ``M`` is the
command path, the PHY read latency, the four beats and the two cycles of the
merge report, 15 cycles at SP0 and 10 at SP3. At SP0 that gives ``B`` of
364,864 cycles, 128 above the table. The cases write full lines only, so
no RMW waits on a merge and the tabled figure is the one checked.

Results
-------

The results are listed in the following table, measured by single runs of
these ``make test`` cases (``dv/unit/sched/test_sched.py`` and
``dv/tb/test_top.py``, one case at a time).

.. table:: Starvation results

   ============================  =========  ========  ========  ============  ============
   Case                          Set point  ``B``     ``X``     Longest wait  Make target
   ============================  =========  ========  ========  ============  ============
   starve_sp1_row_misses         SP1        135,168   1,240     619           make test
   starve_sp2_row_misses         SP2        144,352   866       424           make test
   starve_sp3_row_misses         SP3        342,048   689       471           make test
   starve_sp3_training_catch_up  SP3        342,000   689       485           make test
   starve_sp0_training_catch_up  SP0        363,728   29,799    12,651        make test
   dr19_held_head                SP0        363,714   8,343     96            make test
   starve_row_misses_sp3_hot     SP3        343,008   689       518           make test
   starve_row_misses_sp0_hot     SP0        364,736   8,343     301           make test
   ============================  =========  ========  ========  ============  ============

The longest waits of the two top-level cases were measured with the 16-line
ECC line cache, whose ``B`` was smaller by 48 victim copies.

Before the held head command, the refresh yield and all-bank refresh were
added, an earlier form of the stand-in with per-bank refresh at SP3 left
``starve_sp3_row_misses`` 39 completed lines after 12,000 cycles and a drain,
with a longest wait of 30,781 cycles, because forced per-bank refresh of two
ranks took nearly every slot. The terms of that form of the bound gave no
finite figure at any set point of the test configuration. On that design
``starve_row_misses_sp3_hot`` saw the WRs of 2,170 lines in its run, with a
longest wait of 1,323 cycles, against 6,363 lines and 518 cycles now.
