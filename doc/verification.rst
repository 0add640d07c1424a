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
marked random-init run with ``+verilator+rand+reset+2``.

The testbench models sit behind the PHY ports. The PHY model packs each named
command into LPDDR4 CA frames, and the LPDDR4X model decodes them and checks
them against the device minimums at the running clock. The device model
checks every rule of the command spacing table, bank state, CKE and reset,
the initialization order, refresh rounds, debt and burst limits, MR4 rate and
derating, FSP slot contents, and ODT and VREF per rank. It also holds the
memory contents. The transaction model predicts every AXI response from the
ordering rules of the interface specification and is written without
reference to the RTL.

Test benches
============

The benches are listed in the following table. All of them run under
``make test``.

.. table:: Test benches

   ========================  ============================================================
   Bench                     Scope
   ========================  ============================================================
   ``dv/tb/test_top.py``     top level: every host and register feature, review cases,
                             throughput, reset under traffic, random initial state
   ``dv/unit/port``          one host port against a channel model, every burst form,
                             DECERR, out-of-order return, R and W rate
   ``dv/unit/sched``         scheduler and timing engine against an independent spacing
                             model, hazard order, starvation bound, column rate
   ``dv/unit/refresh``       refresh engine: debt, rounds, urgency, pull-in, MR4, ZQ,
                             the quarter rate at every set point against a bank-state
                             stand-in
   ``dv/unit/regs``          every register's reset value, masks, strobes, PSLVERR,
                             interrupts and set-point views, and the C header
   ``dv/unit/arb``           arbiter QoS order, aging bound and write beat window
   ``dv/unit/ecc``           ECC line cache against a cycle model: hit, miss, fill, wait,
                             victims, pins, room, sector-write queue, copies, flush, and
                             the ECC mode sequence
   ``dv/unit/dfi``           DFI ECC datapath against an independent model of the code:
                             encode, decode, poison, merged check bytes, fill and copy beats
   ``dv/unit/catrain``       CA training engine against the reference sweep: eyes, ties,
                             margin stops, retries, settle times, reset (section 4)
   ``dv/tb/model_tests``     the device, PHY and transaction models on their own, the CA
                             eye family, the reference sweep, CA bus training in the
                             device model and the raw CA path of the PHY model
   ========================  ============================================================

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
   smoke_all_ports-randinit,                   random initial state
   random_mixed-randinit
   ==========================================  ==================================================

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
are TAP_STEP 0, PATTERNS 0, MIN_WIDTH 0 with no passing fine tap, and a fine
window of all 64 taps, whose width does not fit CAT_WIDTH.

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
   training_fails_at_top_set_point         DR-14, closed eyes at SP0 only: the switch that
                                           trains SP0 is refused with CAT_FAIL, FAILED set,
                                           USABLE cleared and no VREF(CA) write, a second
                                           request is refused at once, and the other set
                                           points still switch under traffic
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

Planned cases
=============

The cases below belong to features that have not landed. Each one is entered
here so that the feature lands with its test. They are listed in the
following table.

.. table:: Planned cases

   ==========================================  ==================================================
   Case                                        Covers
   ==========================================  ==================================================
   switch_abort_after_fsp_op_from_top          DR-16, an abort after FSP-OP of a switch from
                                               SP0: FSP-OP is written back at the lowest set
                                               point, and the device model rejects a command
                                               whose clock does not fit the operating slot's CA
                                               settings
   switch_hot_long_ack_to_ready                DR-17, the hottest MR4 rate with a long gap
                                               between acknowledge and ready, the device model
                                               checking postponement
   switch_refresh_late_before_blackout         DR-18, a refresh issued as late as possible
                                               before the blackout, blackout edges outside tFC
                                               counted for every set-point pair
   ==========================================  ==================================================

Results
=======

The figures below were measured by ``make test`` on the release state. The
throughput case runs 20,000 cycles at SP0 of 64-byte bursts, two writes to
one read, with sequential lines per port and no bank shared between ports. It
counts data beats on both PHY interfaces against two beats per cycle. The
shared-bank case (``throughput_sp0_bank_collisions``) spreads the streams over
every bank of both ranks with BANK_XOR on. The ECC-on case
(``ecc_throughput_sp0``) runs the traffic of the first case and counts only
the beats of host lines. ``make test`` prints every figure at its end.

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
   CA training delay within one tap of the     95 %         100.0 %      make test
   eye centre (section 4.4)
   ==========================================  ===========  ===========  =============

One case is a known failure and stays in the suite, marked as an expected
failure: ``test_quarter_rate_sp3_seeds`` in the refresh bench. The README
gives the reason. Three training cases are known failures, listed in the
following table and marked in ``dv/tb/test_top.py`` with their reasons.

.. table:: Known failures of the training cases

   ======================================  ==================================================
   Case                                    Failure
   ======================================  ==================================================
   training_hot_from_sp3_under_traffic     per-bank refresh never gets eight ahead of its
                                           ticks at SP3 and RATE_HOT under traffic, so the
                                           paydown of the first session times out and the
                                           training ends with no result and no interrupt
   training_hot_every_pair_from_sp0        the training of SP3 from SP0 at RATE_HOT, the
                                           last pair of the walk, trips
                                           ``a_debt_postpone_rank0`` of the refresh checker
                                           while the session returns to SP0
   training_switch_busy_in_first_read      FSW_STATUS.BUSY is first seen between 4 and 8
                                           cycles after the write of REQ
   ======================================  ================================================== The case ``rdret_latency_past_limit`` must fail on the read
tracking FIFO overflow assertion, and passes only when it does.

Not yet run
===========

Coverage collection, SymbiYosys proofs of the scheduler's no-loss and
starvation properties, the mutant table and layout are not part of this
release. Synthesis and slow-corner timing run in ``make synth``, outside CI.
The starvation bound of the scheduler is argued in the scheduler description
and exercised in its unit bench, not proven.
