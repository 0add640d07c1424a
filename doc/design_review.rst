==========================
Porphyry-DMC Design Review
==========================

.. sectnum::

Findings
========

The architecture was reviewed from the customer requirements and the
architecture description alone, working concrete cases through it:
operations that meet on the same state, full queues, errors and resets in
mid-operation, and the budgets. Twelve faults were shown with failing cases,
and the architecture was fixed before design work. The findings are listed in
the following table with the test or run that covers each one.

.. table:: Review findings

   =====  ========  =================================================  ==============================================  ==============================================
   Id     Severity  Failing case                                       Fix                                             Test or run
   =====  ========  =================================================  ==============================================  ==============================================
   DR-1   high      A write W to line X issues its WR but stays valid  The hazard compare ignores entries whose final  ``review_dr1_read_and_write_after_wr_issue``
                    until its data leaves the data RAM. A read to X    command has been accepted.                      (make test), the scheduler unit case
                    admitted in that window records W as a blocker                                                     ``dr1_window``, and the bound scheduler
                    that never clears, turns urgent and locks the                                                      assertion ``a_blocker_live`` (every blocker
                    bank.                                                                                              bit names a valid entry that has not issued
                                                                                                                       its final command)
   DR-2   high      A write is compared while entry 5, a read of the   The compare covers lines still ahead in the     ``review_dr2_back_to_back_same_line`` (make
                    same line, issues and frees. The clear misses the  admission pipeline, and the clears of every     test), the scheduler unit case
                    write in the admission pipeline, entry 5 is        cycle the compare spans are applied before the  ``dr2_pipeline``, the Murphi pipeline model
                    reused by a read that blocks on the write, and     vector is stored.                               ``chan_pipe.m`` (make model), and the
                    the write waits on the stale bit: deadlock.                                                        scheduler no-loss proof ``sched_noloss`` (make
                                                                                                                       formal).
   DR-3   high      A full write allocates ECC line E without a fill.  Per-sector valid bits, a fill even on a hit to  ``ecc_review_dr3_full_write_and_fill`` (make
                    A read of another line in E captures an invalid    an invalid sector, one fill per line, a fill    test), the ECC cache unit case
                    sector, or a fill overwrites it with stale bytes.  writes only still-invalid bytes.                ``dr3_full_write``, and the Murphi message
                                                                                                                       model ``chan_msg.m`` (make model)
   DR-4   high      Partial writes hold every merge line after their   A merge line is reserved at admission and a     ``scrub_dr4_merge_pressure``,
                    RDs while an older scrub turns urgent and needs    line is admitted only when one is free.         ``ecc_review_dr4_merge_lines`` and
                    one: deadlock.                                                                                     ``ordering_rmw_against_full_writes`` (make
                                                                                                                       test) with more partial writes than merge
                                                                                                                       lines and a cycle watchdog, the first with the
                                                                                                                       scrubber at a short interval, and the
                                                                                                                       scheduler unit case
                                                                                                                       ``scrub_credit_full_pool``, which runs 40
                                                                                                                       partial writes with a scrub on offer in every
                                                                                                                       cycle
   DR-5   medium    An ACT to a bank at cycle n leaves a second bank   Every accepted command masks conflicting        ``review_dr5_timing_under_refresh_and_mr4``
                    of the rank ready at n+1, breaking tRRD and tFAW,  candidates for the whole pick loop, from every  (make test) with the device model checking
                    and a REFPB is followed by an ACT inside tRFCpb.   source.                                         every spacing rule, and the bound timing
                                                                                                                       checker at every accepted command
                                                                                                                       (``a_trrd``, ``a_tfaw``, ``a_trfcpb`` and the
                                                                                                                       other spacing assertions)
   DR-6   medium    A one-cycle pick-to-ready loop does not close at   A registered pick, a two-cycle mask and timers  ``throughput_sp0`` and
                    the slow corner, and a registered loop with plain  loaded with their value less the loop depth.    ``review_dr6_page_hit_reads`` (make test), and
                    timers allows a column command only every five or                                                  the slow-corner timing of the pick path (make
                    six cycles.                                                                                        synth)
   DR-7   medium    A fill returns eight sectors in four cycles, but   ECC cache data in two banks split on sector     ``ecc_review_dr7_fills_and_writes`` and
                    one 1R1W macro writes one sector a cycle.          bit 0, with a forwarded four-entry queue that   ``ecc_throughput_sp0`` (make test), the ECC
                                                                       holds WRs while nearly full.                    cache unit cases ``dr7_fill_collision`` and
                                                                                                                       ``fill_burst_writes``, the proof ``ecc_queue``
                                                                                                                       (make formal), and the bound ECC assertions
                                                                                                                       ``a_fill_beat_written``,
                                                                                                                       ``a_queue_no_overflow`` (no fill beat or
                                                                                                                       sector write dropped, the queue never
                                                                                                                       overflows) and ``a_wr_hold_bound``
   DR-8   high      Two reads miss and their fills, in each other's    Fills and write-backs are allocated with the    ``ecc_review_dr8_crossed_banks`` (make test)
                    banks, enter later and younger. The reads turn     line and older than it, the fill is a blocker,  with a short starvation threshold, the
                    urgent and hold the banks their fills need.        and blocked entries hold nothing.               scheduler unit case ``ecc_dr8_crossed_fills``,
                                                                                                                       the two-line Murphi model ``chan_cross.m``
                                                                                                                       (make model), and the proofs ``sched_starve``
                                                                                                                       (every blocker older than the entry it blocks)
                                                                                                                       and ``sched_head`` (make formal). The head's
                                                                                                                       progress within its step is not proven.
   DR-9   high      After boot only slot 0 is written. A training      Each session first writes the target's full     ``training_first_switch_untrained_top`` (make
                    session for the top set point runs from slot 1     mode-register set into the inactive slot.       test): the first switch to an untrained SP0
                    with reset-default ODT.                                                                            after boot trains it first, and the device
                                                                                                                       model sees the target's full mode-register set
                                                                                                                       written into the inactive slot before CBT; the
                                                                                                                       device checks the slot on every command.
   DR-10  high      During training the refresh tick keeps the old     Counters reload from the running set point at   The refresh unit cases ``test_freq_window``,
                    set point's count, and debt reaches three times    each clock change with one tick of debt, and    ``test_switch_sequence`` and
                    the postponement limit.                            sessions stop when the margin runs out.         ``test_margin_flag``, and
                                                                                                                       ``training_hot_every_pair_from_sp3``,
                                                                                                                       ``training_hot_every_pair_from_sp0`` and
                                                                                                                       ``training_stopped_by_refresh_margin`` (make
                                                                                                                       test) with the device model checking
                                                                                                                       postponement in real time;
                                                                                                                       ``switch_hot_long_ack_to_ready`` covers the
                                                                                                                       switch.
   DR-11  high      The PHY never answers after FSP-OP is written.     Ready tagged with the set point, request        ``switch_abort_no_ready``,
                    The write-back goes out in a state the device      withdrawn before another, and on abort wait     ``switch_abort_late_ready``,
                    rejects, and a late untagged ready is taken as     tFC, write FSP-OP back, wait tFC, resume.       ``switch_abort_wrong_tag``,
                    the return to the old clock.                                                                       ``switch_abort_no_ack_from_sp0`` and
                                                                                                                       ``switch_fatal_return`` (make test), the
                                                                                                                       sequencer unit cases
                                                                                                                       ``test_abort_after_fspop`` and ``test_fatal``,
                                                                                                                       the bound sequencer assertion
                                                                                                                       ``a_req_after_ack_low`` (no new request before
                                                                                                                       the acknowledge is seen low), and
                                                                                                                       ``stress_switch_long`` (make stress), 200
                                                                                                                       switches under traffic with injected handshake
                                                                                                                       faults and training failures
   DR-12  high      Counting tFC in cycles with the larger register    tFC is timed in fixed-point nanoseconds from a  ``switch_every_pair`` (make test) measures the
                    misses tFC plus 64 cycles from 3200 to 800 MT/s.   per-set-point clock period register.            blackout of all 12 ordered pairs, worst 40
                                                                                                                       edges outside tFC against 64, and the
                                                                                                                       sequencer unit case ``test_blackout_share``
                                                                                                                       times tFC in real time
   =====  ========  =================================================  ==============================================  ==============================================

Second reading
==============

A second reading of the architecture from the requirements found six more
faults, each shown with a failing case. The architecture was fixed for each,
and the fix is stated in the interface specification. The findings are listed
in the following table.

.. table:: Findings of the second reading

   =====  ========  =================================================  ==============================================  ==============================================
   Id     Severity  Failing case                                       Fix                                             Test or run
   =====  ========  =================================================  ==============================================  ==============================================
   DR-13  high      Fill F in entry 25 issues its RD and frees the     A fill's entry stays allocated until its data   ``ecc_review_dr13_fill_reuse`` (make test),
                    entry. Fill G for another ECC line reuses entry    is in the cache, and its blocker bit is         the scheduler unit case
                    25 and read S records bit 25. F's data clears bit  cleared in the same cycle as the entry is       ``ecc_dr13_fill_reuse``, the bound scheduler
                    25 in S's vector, so S captures check bytes        freed.                                          assertions ``a_fill_freed_at_done`` and
                    before G's data has arrived.                                                                       ``a_blocker_live`` (no fill entry freed before
                                                                                                                       its data, every blocker bit names a valid
                                                                                                                       entry), and the Murphi pipeline model
                                                                                                                       ``chan_pipe.m`` with the rule turned off as
                                                                                                                       the counterexample setting
                                                                                                                       ``pipe_fill_freed_at_rd`` (make model)
   DR-14  high      The target's CA eye is closed. The session writes  Every session returns the clock and the CA      ``training_fails_at_top_set_point`` (make
                    VREF(CA) and exits CBT at the target's clock, the  delays to the old set point before VREF(CA) is  test): closed eyes at SP0 only, the device
                    DRAM misses the exit and stays in CBT while        written and CBT is exited.                      model rejects any command sent through a
                    traffic resumes.                                                                                   closed eye, every session returns to the old
                                                                                                                       clock before CBT exit, and the switch to SP0
                                                                                                                       is refused.
                                                                                                                       ``training_stopped_by_refresh_margin`` stops
                                                                                                                       sessions by the margin and requires at least
                                                                                                                       one of them to end at a failing point.
   DR-15  high      With ECC on a check byte for data 1 stays dirty    Turning ECC off writes back every dirty ECC     ``ecc_review_dr15_flush_then_zero`` (make
                    in the cache. ECC is turned off, memory is zeroed  line and invalidates the cache before ECC_ON    test) and the ECC cache unit case
                    and ECC is turned on. A read hits the old cache    clears, and software zeroes data and carve-out  ``flush_and_invalidate``
                    line and corrects zero to 1 with OKAY.             before ECC is turned on again.
   DR-16  high      After FSP-OP of a switch from 3200 MT/s to a low   An abort after FSP-OP requests the lowest set   ``switch_abort_no_ack_from_sp0`` (make test)
                    set point, the handshake times out and the FSP-OP  point as a recovery clock, writes FSP-OP back   aborts after FSP-OP from the top set point,
                    write-back goes out at 3200 MT/s through the low   there and waits tFC before the old clock.       and the device model rejects every command but
                    set point's VREF(CA) and CA termination.                                                           MRW at the recovery clock while the operating
                                                                                                                       slot does not hold the running set point.
                                                                                                                       ``switch_abort_no_ack_at_recovery`` and
                                                                                                                       ``switch_abort_no_ready_at_recovery`` cover an
                                                                                                                       old set point that is the recovery set point.
   DR-17  high      At the quarter refresh rate a clock of 20 ns       Between acknowledge and ready, refresh time     ``switch_hot_long_ack_to_ready`` and
                    period starts right after acknowledge and ready    advances by the longer period on every edge     ``training_hot_long_ack_to_ready`` (make
                    comes 500 ns later. The tick counter sees 25       and every tick is added to the debt.            test), with the device model checking
                    edges against a count of 49 and records one tick                                                   postponement in real time (highest device debt
                    where about four were due.                                                                         40 in the switch case and 19 in the training
                                                                                                                       case, against 64), and the refresh unit case
                                                                                                                       ``test_freq_window``. The training case trains
                                                                                                                       SP0 from SP3 and SP3 from SP0 with 500 ns from
                                                                                                                       acknowledge to ready at every clock change of
                                                                                                                       its sessions.
   DR-18  medium    The last paydown refresh issues just before the    After paydown new refreshes are held off and    ``switch_refresh_late_before_blackout`` (make
                    blackout, and FSP-OP waits about 56 cycles for     traffic runs until every refresh-busy timer     test) requires a REFPB in the paydown of at
                    tRFCpb, so the blackout outside tFC reaches 65 to  has expired.                                    least half its switches and measures at least
                    74 cycles against 64.                                                                              245 ns from the last REFPB to FSP-OP against
                                                                                                                       tRFCpb of 140 ns and at most 38 blackout edges
                                                                                                                       outside tFC against 64. The case cannot place
                                                                                                                       the REFPB in the last possible cycle.
   =====  ========  =================================================  ==============================================  ==============================================

Starvation bound review
=======================

A review of the finite starvation bound of the scheduler description found two
more faults, each shown with a failing case. The fix of each is stated in the
scheduler description. The findings are listed in the following table.

.. table:: Findings of the starvation bound review

   =====  ========  =================================================  ==============================================  ==============================================
   Id     Severity  Failing case                                       Fix                                             Test or run
   =====  ========  =================================================  ==============================================  ==============================================
   DR-19  high      The head's ACT to rank 0 bank 2 is held            A held head command goes ahead only while its   The scheduler unit case ``dr19_held_head``
                    presented. Urgent refresh takes the slot with a    own stage 2 candidate is still formed, and      (make test): an urgent line's ACT with the
                    REFPB to bank 5 (or bank 2). The held ACT's        that candidate carries the masks of the         slot taken in each cycle of a chain of one to
                    registered permit does not show the REFPB yet,     commands accepted in the two cycles before and  three stolen commands (REFPB to bank 5 or bank
                    so the ACT is accepted in the next cycle, inside   in the current one, so a command issued in the  2, MRW and MRR of either rank) at every offset
                    tRRD (or tRFCpb).                                  slot withdraws it as it masks any candidate.    from three cycles before to three after the
                                                                                                                       ACT's first presentation, checked by the
                                                                                                                       spacing model and the bound timing checker
                                                                                                                       (``a_trrd``, ``a_trfcpb`` and the other
                                                                                                                       spacing assertions), and
                                                                                                                       ``starve_row_misses_sp0_hot`` (make test), row
                                                                                                                       misses on every bank of both hot ranks at SP0
                                                                                                                       with the device model checking every spacing
                                                                                                                       rule.
   DR-20  medium    A training session ends with each rank's debt      The bound adds ``X`` for every quiesce that     The scheduler unit cases
                    near POSTPONE and the queued entries urgent.       begins while a line waits: the pull-in, the     ``starve_sp3_training_catch_up`` and
                    Every refresh is then forced, POSTPONE - URGENT +  sequencer's MRWs and a catch-up of ``K``        ``starve_sp0_training_catch_up`` (make test):
                    1 pairs per rank spaced by tPBR2PBR, and eight or  forced REFPBs per rank, with the head's bank    two sessions under row misses that end at a
                    more hit the head's bank. The bound had no term    refreshed ``ceil(K / 8)`` times, or one burst   debt of 51 and 53 with the queued lines
                    for them.                                          of ``K`` REFABs in all-bank mode.               urgent, at SP3 in all-bank mode and at SP0 in
                                                                                                                       per-bank mode with URGENT 0, every refresh of
                                                                                                                       the catch-up forced and reaching the head's
                                                                                                                       bank, and every line's wait checked against
                                                                                                                       ``B`` with its quiesce terms.
   =====  ========  =================================================  ==============================================  ==============================================

DQ training and drift tracking review
=====================================

Concrete cases of DQ training and drift tracking were worked through the DQ
training and drift tracking section of the interface specification, each
against the rule that closes it. The findings are listed in the following
table with the test of each one. A row says that its test passes only where
the case passed on the commit named.

.. table:: Findings of the DQ training and drift tracking review

   =====  ========  =================================================  ==============================================  ==============================================
   Id     Severity  Failing case                                       Fix                                             Test or run
   =====  ========  =================================================  ==============================================  ==============================================
   DR-21  high      Between leveling taps the trainer leaves the slot  Write leveling runs in sessions under the       The device model rejects every command but the
                    to a REFPB, MRR or ZQ command, which the device    refresh margin, as CA training does, with       exit MRW to a rank in leveling.
                    does not accept while it levels. Holding them      refresh pulled in first and every command but   ``test_leveling_sessions`` of the trainer unit
                    instead for a whole leveling pass of 64 taps       the exit MRW kept from the rank while it        bench and ``test_leveling_hold`` of the
                    outlasts the postponement window at the quarter    levels. MRR is held for the whole of DQ         refresh unit bench pass, and the refresh
                    rate. An MR4 read between two read-eye points      training, and refresh runs at the quarter rate  checker asserts ``a_lev_only_mrw``. At the top
                    returns through a read path set to a sweep point,  with derating from the start of the training    ``dqtrain_init_and_untrained_switch`` (make
                    so the rate is misread and refresh can run too     until its first MR4 read after it.              stress) passes, and at commit 66065c8
                    slowly.                                                                                            ``dqtrain_reset_mid_training``,
                                                                                                                       ``dqtrain_leveling_hot_margin`` and
                                                                                                                       ``dqtrain_mr4_change_during_training``
                                                                                                                       (make stress) pass as well, run together
                                                                                                                       with the other DQ cases.
   DR-22  high      Set point T is trained and the chip stays at S     The correction is recomputed from the trained   ``dqtrain_drift_switch_back`` (make stress)
                    for 200 intervals under the fastest ramp. T is     baseline at every measurement by the taps-per-  trains SP0, stays at SP3 under the fastest
                    never marked stale, and a switch back to T         count multiply, and after every switch WRs      ramp and switches back under write traffic,
                    restores its old write delay, so writes land       wait for one measurement at the new set point.  with the device model checking every WR
                    outside the eye with multi-bit errors before the   A correction at the drift limit marks the set   against the drifted eye. It was not run on
                    next measurement corrects one tap.                 point stale, and it is retrained before         this RTL. The
                                                                       traffic.
                                                                                                                       recomputation from the baseline is checked by
                                                                                                                       the drift unit bench and by
                                                                                                                       ``dqtrain_drift_tracking_short`` (make test),
                                                                                                                       which passes at commits 98e61a2 and 47b8f91.
   DR-23  medium    Software retrains the running set point S after a  The results and VREF(DQ) are saved before the   ``dqtrain_retrain_fails_twice`` (make test)
                    drift limit, and both attempts fail in the write   retraining and restored on a second failure. S  retrains with closed eyes and reads back every
                    eye. VREF(DQ) of rank 0 is left at the last sweep  stays usable and is marked stale, and the       line written afterwards, with status and
                    code, S is marked unusable with nowhere to return  training-failure interrupt is raised.           interrupt checked. It passed in a run of the
                    to, and traffic resumes on the settings of the                                                     case alone (3.49 ms simulated). The sequencer
                    sweep.                                                                                             unit bench checks the restore against its
                                                                                                                       stand-ins (``test_dq_retrain``).
   DR-24  medium    Every port writes and reads whole lines, two to    The cache holds 64 ECC lines per channel, the   ``ecc_throughput_sp0_misses`` (make test)
                    one, at random columns of row 0 of two banks of    four ECC lines of an open row in each of the    measures 70.6 % host beats, with fills and
                    rank 0, so a channel has eight open rows whose     16 banks. Each of its two data banks holds 256  write-backs at 17.4 % of the data beats. The
                    ECC lines number 32 against the 16 of the cache.   words.                                          ECC cache unit cases run against the 64-line
                    Fills and write-backs take 45 % of the data                                                        cycle model, and the cache proofs run at 16
                    beats, and host beats reach 41.8 % of peak                                                         lines (make formal).
                    against the 68 % target.
   =====  ========  =================================================  ==============================================  ==============================================
