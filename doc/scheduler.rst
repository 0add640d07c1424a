==========================================
Porphyry-DMC Scheduler and Timing Engine
==========================================

.. sectnum::

Design
======

Each channel holds one ``pdm_sched`` and one ``pdm_timing``. The scheduler
keeps 32 entries, admits one line per cycle from the arbiter together with
the ECC fill and write-back it needs, tracks same-line hazards and offers one command per cycle to ``pdm_dfi``. The timing
engine follows every accepted command of the channel, from any source, and
returns registered ready vectors and the open row of each bank. Together they
form a two-cycle pick loop: ready vectors and bank state are registered in
the timing engine, the candidates of stage 1 are registered, and the pick of
stage 2 is registered before it drives ``sched_cmd_*``.

The modules are listed in the following table.

.. table:: Modules

   ==================  ====================================================
   Module              Contents
   ==================  ====================================================
   pdm_sched           entry storage, entry phases, counts, bank use
   pdm_sched_adm       credits, allocation, hazard compare, blocker vectors
   pdm_sched_pick      masks, candidates, direction, classes, oldest pick,
                       held head command
   pdm_age_matrix      32 by 32 relative age of the entries
   pdm_timing          register copy, rank and channel counters, ready flops
   pdm_timing_bank     open row and spacing counters of one bank
   pdm_timing_cnt      saturating spacing down-counter
   ==================  ====================================================

Admission
=========

The scheduler reads the registers listed in the following table.

.. table:: Registers

   ============  ===========  ====================================================
   Register      Field        Use
   ============  ===========  ====================================================
   SCHED_WM      WR_HIGH      queued writes that turn the bus to writes
   SCHED_WM      WR_LOW       queued writes that turn the bus back to reads
   SCHED_STARVE  [15:0]       cycles after which an entry is urgent
   SCHED_QOS     HIGH_QOS     lowest QoS of the high-QoS class
   ============  ===========  ====================================================

An entry index is also the line's slot in the channel data RAM. Host lines
take entries 0 to 23 and channel work (ECC fills, ECC write-backs and scrubs)
takes entries 24 to 31, so host traffic can never take the entries that its own
lines wait on. An RMW, an ECC write-back and a scrub each take one of the eight
merge lines at admission and keep it until the entry is freed.

One admission cycle admits up to three entries, in age order: the ECC
write-back (oldest), the ECC fill, and the line (youngest). The line is a host
line or a scrub (``arb_req_kind`` = SCRUB), which the arbiter presents like a
host line without beats. A write-back can also be admitted without a line,
which is how the ECC line cache is flushed. The fill takes the lowest free
channel entry, the scrub the lowest free channel entry above the fill's, and
the write-back the highest. The RMW or scrub takes the lowest free merge line
and the write-back the highest. All five are registered, so they never depend
on the admission signals of the same cycle.

Admission runs in two stages. In stage A (the cycle of ``arb_req_valid``) the
line takes the entry named by ``sched_adm_entry``, its fields are written, and
its address ``{rank, bank, row, col}`` is compared with every valid entry that
has not yet issued its final command. In stage B the matches become the
entry's blocker vector. The entry offers no command while it is in stage B.
A line still in stage B has its fields in the array already, so the compare
in stage A also covers the line one place ahead in the pipeline.

``sched_ready_rd``, ``sched_ready_wr``, ``sched_ready_rmw`` and
``sched_ready_scrub`` are registered.
Each is computed from the entry count after the admissions and frees of the
cycle, plus one for a line that may have been granted against the credit
shown in that cycle and so may still arrive. A grant made while the credit is
high is therefore always admitted one cycle later. The entry index and merge
line offered to the next admission are registered from the entries and lines
free at the end of the cycle, without the frees of that cycle.

With ECC on, the four credits also need ``ecc_room`` and room in the channel
pool and merge lines for two more lines after the admissions and frees of the
cycle. These are the line that may still arrive and the line the credit
admits, and each is counted by what its kind can need, as given in the
following table. The kind of the line that may still arrive is taken from the
credits shown in the cycle, the larger need when more than one was high, so a
scrub credit shown in a cycle makes every credit of the next cycle count three
channel entries and two merge lines for it.

.. table:: Pool needs of one line with ECC on

   ==========  ===============  ===========
   Kind        Channel entries  Merge lines
   ==========  ===============  ===========
   READ        2                1
   WRITE       1                1
   RMW         2                2
   SCRUB       3                2
   ==========  ===============  ===========

A scrub needs its own entry, a fill and a write-back, and its own merge line
and the write-back's. ``sched_ready_scrub`` also needs room for one host line
of the largest need (two channel entries and two merge lines) on top of the
scrub and the line that may still arrive. The host credits of the next cycle
then never fall because of a scrub credit, whether or not a scrub arrives.
``sched_ready_scrub`` is low while ECC is off, while a
SCRUB entry is valid after the frees of the cycle, in the cycle after a SCRUB
is admitted, and in the cycle after it was shown high, because a scrub granted
against it may still arrive. Only one scrub is therefore ever in the queue, and
the credit is high in at most every other cycle.

While ``arb_scrub_aged`` is high with ECC on, ``sched_ready_rd``,
``sched_ready_wr`` and ``sched_ready_rmw`` are held low from the next cycle
on. The arbiter raises the flag when its scrub request has waited ARB_AGE
cycles and lowers it in the cycle after the grant. A line granted against a
credit shown in the cycle the flag rises still arrives and is counted as
ahead. After that no channel work arrives except a write-back presented
alone, so the pool drains by its own frees until ``sched_ready_scrub`` can be
shown, the arbiter grants the scrub, and the host credits return one cycle
after the flag falls. Each aged grant therefore costs the host lines at least
two cycles of credit. The flag has no effect while ECC is off.

A full write can never need a fill, so ``sched_ready_wr`` stays high with one
channel entry fewer than ``sched_ready_rd``. ``sched_ready_ecc`` keeps the
reserve of two lines of any kind (four channel entries and four merge lines)
and tells the ECC unit that a write-back presented alone in the next cycle
will be admitted. With ECC off the credits are those of the host pool alone.

The entry kinds and their commands are listed in the following table. A fill
or write-back takes the QoS of the line admitted with it, and zero when it is
admitted alone.

.. table:: Entry kinds

   ==========  ===========================  =============  ====================
   Kind        Commands                     Final command  Entry freed
   ==========  ===========================  =============  ====================
   READ        RD                           RD             at RD accept
   WRITE       WR after beat 3              WR             ``dfi_wr_done``
   RMW         RD, merge, WR after beat 3   WR             ``dfi_wr_done``
   ECC_FILL    RD                           RD             ``ecc_fill_done``
   ECC_WB      WR, or RD, merge, WR         WR             ``dfi_wr_done``
   SCRUB       RD, merge, WR                WR             ``dfi_wr_done``
   SCRUB       RD, merge                    merge report   at the merge report
   ==========  ===========================  =============  ====================

A scrub takes the second row when ``dfi_merge_fixed`` is high with its merge
report (the line had a corrected word) and the third row otherwise. Its WR
writes the corrected line from its merge line. A scrub that ends at its merge
report clears its blocker bits in every vector and frees its entry and merge
line in that cycle, and leaves the queued write count, which it joined at
admission as every write kind does.

The arbiter sends beats 1 to 3 of a write in the three cycles after the
request, and grants no other write in that time, so a single pointer marks the
entry whose beat 3 (``arb_beat_index`` = 3) is awaited. An RMW waits after its
RD until ``dfi_merge_valid`` names its merge line.

An ECC write-back offers no command, not even ACT or PRE, until
``ecc_copy_done_valid`` names it. It then issues a WR when it was admitted
with ``ecc_adm_wb_full`` and otherwise a RD, the merge wait and a WR, like an
RMW. Its data is in its merge line, so it has no beats to wait for.

A fill stays allocated after its RD, outside every compare and offering no
command, until ``ecc_fill_done_valid`` names it. Its blocker bit is then cleared
in every vector and the entry is freed in the same cycle, so a reused index can
never receive a stale fill's clear. Every RD and WR carries ``sched_cmd_ecc``
and ``sched_cmd_eline`` from its entry. A presented RD of an entry that uses
ECC is withdrawn while ``ecc_col_hold`` is high, because the cache read ports
belong to a copy in those cycles. A presented WR of an entry that uses ECC is
withdrawn while ``ecc_copy_lines`` has the bit of its cache line set, so a
sector write never reaches a line that is still to be copied. WRs of other
lines go ahead during a copy. Fills and write-backs do not use ECC in this
sense and are not held.

Hazards
=======

A new entry records as blockers the entries to the same line where either
entry is a write. RMW, ECC_WB and SCRUB count as writes. In the same cycle
the fill is compared as a read of its ECC line address, and the write-back as
a write of its own, with the channel entries, which are the only ones that
hold ECC line addresses. A fill therefore waits for an older write-back of the
same ECC line. The line's vector also takes the fill admitted with it and the
pending fill named by ``ecc_adm_wait_entry``, when that entry still holds a
fill. Entries whose final
command has been accepted are left out of the compare, so a WRITE that
waits for ``dfi_wr_done`` after its WR blocks nothing. A blocker bit clears
in the cycle its entry's final command is accepted, for a fill in the cycle
of its ``ecc_fill_done_valid``, and for a scrub without a WR in the cycle of
its merge report. An entry with any blocker bit set offers no command. A host
write admitted after a scrub of its line therefore waits for the scrub's WR or
merge report, and a scrub admitted after a host write waits for that write's
WR and then reads the host's data.

The compare of stage A uses entry state of cycle ``a`` and the vector is
stored at the end of cycle ``a+1``. The clears of both cycles are removed from
the vector before it is stored. An index freed and reused in that window
therefore never leaves a stale bit, and the vectors of entries already stored
lose the same clears in the same cycles.

Pick
====

Stage 1 forms three candidate bits per entry from registered state.

* A column candidate needs the bank open on the entry's row, the entry in its
  RD phase or in its WR phase with its beats in, the matching ``tim_rd_ready``
  or ``tim_wr_ready`` bit, and the entry's direction equal to the bus
  direction. A WR also needs its rank's ``dfi_wr_hold`` bit low.
* An ACT candidate needs the bank closed, ``tim_act_ready``, the bank outside
  ``ref_block``, the rank's ``ref_urgent`` bit low and the entry's row
  direction equal to the bus direction.
* A PRE candidate needs the bank open on another row, ``tim_pre_ready``, no
  unblocked queued entry of the bus direction hitting the open row (unless the
  entry is the oldest urgent entry) and the entry's row direction equal to the
  bus direction.

An RMW or a scrub waiting for its merge counts as a write for ACT and PRE.
``dfi_wr_hold`` comes from the update window and write holds of
``pdm_dfi`` (interface specification, DQ training and drift tracking). It
stops only the WR of a held rank, so the rank's ACT, PRE and RD candidates
are formed as before, and an entry in its WR phase on a held rank does not
count as able to move when the bus direction is chosen. When no read can
move, a held WR that does not hit its row still turns the bus to writes, so
its row is opened during the hold and its WR can follow as soon as the hold
ends. A read that can move turns the bus back, because held WRs do not count
as write work.
While a rank's ``ref_urgent`` bit is high, its banks in ``ref_block`` form no
column candidate. Stage 1 also forms one PRE candidate per bank in
``ref_block`` that is open and ready.

Stage 1 registers, with the candidates, which entries were freed in its
cycle. Stage 2 drops the candidates of those entries and of the entries freed
in its own cycle, whatever freed them, so a command never reaches an entry
that has lost the request that offered it. An entry freed in the cycle its
command is presented still holds that request, and the command goes out.
The free of the stage 2 cycle is formed from the accept in parallel with the
stage 2 masks of the accepted command and is no deeper than they are.

A ready vector seen in cycle ``c`` covers the commands accepted up to
``c-2``. Candidates formed in cycle ``c`` are therefore masked against the
commands accepted in ``c-1`` and ``c`` in stage 1, and against the command
accepted in ``c+1`` in stage 2. The masks are listed in the following table.

.. table:: Masks from an accepted command of any source

   ========================================  ================================================
   Accepted command                          Candidates masked
   ========================================  ================================================
   ACT, REFPB                                every candidate of the bank, ACT of the rank
   RD, WR                                    every candidate of the bank, every column command
   PRE                                       every candidate of the bank
   MRR                                       every candidate of the rank, every column command
   PREA, REFAB, MRW, ZQSTART, ZQLATCH, CBT   every candidate of the rank
   ========================================  ================================================

Stage 2 takes the first non-empty group in the following order and selects
its oldest entry with the age matrix. Entry ``e`` wins when it is in the group
and no older entry is, which is a 32-input AND-reduce per entry.

.. table:: Pick order

   =====  ==================================================================
   Order  Group
   =====  ==================================================================
   1      the head's command presented and not accepted in this cycle,
          while its own candidate survives the masks
   2      PRE of a bank in ``ref_block``, lowest bank first
   3      urgent entries, any command
   4      high-QoS entries (QoS at least HIGH_QOS), column commands
   5      high-QoS entries, ACT and PRE
   6      other entries, column commands
   7      other entries, ACT and PRE
   =====  ==================================================================

The pick is registered with its entry, kind, port, slot and merge line. An
entry changes state only in a cycle in which ``dfi_sched_accept`` is high.
``sched_cmd_valid`` is low while ``fsw_traffic_en`` is low. An ACT to a bank
that has entered ``ref_block`` or to a rank whose ``ref_urgent`` bit has risen
since it was picked is withdrawn, and so is a RD or WR to a bank in
``ref_block`` of such a rank. A WR candidate is also dropped in stage 2, and a
presented WR withdrawn, in any cycle in which its rank's ``dfi_wr_hold`` bit
is high, because a window request can raise it inside the loop.

On streaming page hits the loop reaches a column command every four cycles
with tCCD = 4. A column command accepted in cycle ``n`` clears the bus mask
for candidates formed in ``n+2``, whose ready vector already shows tCCD met,
and the pick reaches the port in ``n+4``.

Batching and page policy
========================

The bus stays in one direction. It turns to writes when the queued write
count (WRITE and RMW entries that have not issued WR) reaches WR_HIGH and a
write can move, and back to reads when the count falls to WR_LOW and a read
can move. It turns earlier when the current direction has nothing that can
move and the other has, or when an urgent or high-QoS entry that can move
waits in the other direction and none waits in the current one. An entry can
move when it can issue a column command, ACT or PRE apart from spacing, and a
write also counts while it waits for its beats. A miss can move unless its
bank is held by a row that another entry of the miss's own direction hits.
WR_LOW must be below WR_HIGH.

Both refinements keep the bus from turning for a short lull. A write
direction whose remaining writes wait for beats, or wait on rows that only
reads hit, would otherwise turn to reads and pay tWTR and tRTW for a batch
of a few lines.

The page policy is open page. A row is closed only when no unblocked queued
entry of the bus direction hits it, when the oldest urgent entry needs another
row of the bank, or when the bank is in ``ref_block``. A blocked entry, such as
a read waiting for its ECC fill, does not keep its row open. The ECC line of a
data line lies in the other half of the banks, so two ports whose streams use
each other's ECC banks would otherwise hold each other's fills. Each waiting
read would keep open the row that the other read's fill must close, and both
would wait until a refresh or the starvation bound closed one of the rows.
A row left open by the other direction is closed by a miss of the current one
even while entries of the other direction still hit it, and those entries
open it again after the next turn. ACT and PRE are offered only for entries of the
current direction, because a row opened for the other direction would hold its
bank against the current one. They are offered for every bank at once, so the
row misses of other banks overlap the data transfers of the open rows.

Urgency and starvation bound
============================

Every entry loads SCHED_STARVE at admission and counts down in every cycle
with ``fsw_traffic_en`` high. At zero it is urgent. The oldest urgent entry
that can issue (past stage B, unblocked, copied if a write-back, and not
waiting for beats, a merge or a fill) is the head. The head's bank is masked
for every other entry, the head may close a row that other entries hit, and
the bus direction follows the head. While the head hits its open row and its
WR is not held, the column candidates of the other rank are masked for every
other entry as well. Each column command of the other rank restarts the
head's tRTRS, and with tCCD below tRTRS a stream of them would otherwise
pass the head for as long as it lasted. ``sched_head_valid`` and
``sched_head_rank`` tell the refresh engine, one cycle late, that a head
waits and on which rank.

Once the head's command is presented it stays presented until it is accepted
or its permit falls. A head command that was presented and not accepted wins
stage 2 of the next cycle ahead of every group of the pick order, refresh PREs
included, as long as its own stage 2 candidate is still formed. That
candidate carries the masks of the commands accepted in the two cycles
before and in the current one, so a command that another source issued in the
slot withdraws the held command exactly as it masks any candidate. The
registered permit of the held command cannot yet show such a command, and
the mask is what keeps, for example, a held ACT from following a REFPB of its
rank inside tRRD. A slot taken by a command that places no rule on the head
costs the head one cycle, and a conflicting command costs its full spacing.

While a head waits on a rank, refresh of that rank that the debt does not
force holds no bank and issues no REFPB (interface specification, Refresh
section), because a REFPB would restart the rank's ACT spacing under the head.
Forced refresh goes on, which is refresh at or above URGENT, a pull-in, the
all-bank fallback and the REFAB bursts of all-bank mode. During a long head
time the rank's debt therefore rises to URGENT and is then paid at one REFPB
per per-bank interval, with a catch-up after any quiesce that leaves it above
URGENT. At 400 MT/s with the quarter refresh rate a per-bank interval is six
cycles, and forced per-bank refresh of two ranks leaves the head no room
there, so each set point has a refresh mode (TREFI.ALL_BANK). In all-bank
mode a rank is refreshed in REFAB bursts that start at URGENT and leave the
debt below eight, which frees the rank for about URGENT - 8 intervals between
bursts. Bursts were chosen over one REFAB per all-bank interval because the
closing of eight banks and tRFCab leave only a few cycles of each 48-cycle
all-bank interval at 400 MT/s, too few for a row miss.

An entry issues its final command within ``B + n X`` counted cycles of its
admission, where ``n`` is the number of quiesces (a frequency switch from
its pull-in request, or a training session) that begin while it waits.
Cycles with ``fsw_traffic_en`` low and the two cycles after each rise are not
counted. A command is issued only when the enable was high in both cycles of
the pick loop and is high in the cycle it is presented, so an enable that
toggles every cycle lets no command issue at all. The terms common to both
refresh modes are listed in the following table. The registers are those of
the running set point.

.. table:: Terms of the starvation bound

   ===========  ===============================================================
   Term         Value
   ===========  ===============================================================
   ``S``        SCHED_STARVE
   ``N``        32, the queue depth
   ``L``        4, the cycles from a command's accept to the next dependent one
   ``D``        DERATE, or 0 when derating is never active
   ``I``        the per-bank interval at the fastest rate the set point runs,
                TREFI at RATE_1X and TREFI / 4 (rounded down) at the quarter
                rate
   ``R``        the ranks in use, 1 or 2
   ``G``        2 with two ranks and 0 with one, the other rank's forced PRE
                and REFPB in one interval
   ``M``        cycles from an RMW's or scrub's RD accept to its
                ``dfi_merge_valid``
   ``F``        cycles from a fill's RD accept to its ``ecc_fill_done_valid``
   ``Q``        cycles from a write-back's admission to its
                ``ecc_copy_done_valid``
   ``T_pre``    max(tRAS + D, tRTP, tWRPRE)
   ``T_act``    max(tRPpb + D, tRPab + D, tRC + D, tRRD + D, tFAW, tRFCpb)
   ``T_col``    max(tRCD + D, tCCD, tRTRS, tRTW, tWTR, tWTRR)
   ``U_act``    tRRD + D, the rule an ACT already in the loop places on the
                head's ACT
   ``U_col``    max(tCCD, tRTRS, tRTW, tWTR, tWTRR), the same for a column
                command
   ``S_pre``    T_pre + 4 L
   ``S_act``    T_act + L + 3 (U_act + L)
   ``S_col``    T_col + L + 3 (U_col + L)
   ``E_m``      max(tMRR, tMRD, tZQLAT, tCCD, tRTRS) + L, one MRR, MRW,
                ZQSTART or ZQLATCH against the head
   ``V``        1 / MR4_INTERVAL + 2 / ZQ_INTERVAL + (2 n_r + 2) /
                DRIFT_INTERVAL, the MRR, ZQ and drift tracking commands of a
                rank per cycle (the last term is 0 with DQT_CTRL.DRIFT_EN
                clear)
   ``n_r``      the runs of one drift measurement, one more than its late
                stops and at most four
   ``W_u``      WL + 6 + L, the WR hold of one update window of drift
                tracking and the loop that presents the head's WR again, or 0
                with DRIFT_EN clear
   ``X_d``      R (n_r RUN + (2 n_r + 2) E_m + M + W_u), the WR hold after a
                switch until one measurement of each rank has set its
                correction, or 0 with DRIFT_EN clear
   ``P``        64 + N, the ECC victim copies that start within one head time
   ``O``        2 (N - 1) (U_act + L), the row commands of older urgent
                entries
   ``J``        POSTPONE + 17, the refresh a rank can issue ahead of its
                elapsed intervals
   ``T_close``  max(tRAS + D, tRTP + 2, tWRPRE + 2, 5), from a tick to the
                first PRE of a bank that refresh has just claimed
   ``H``        X_0 / (1 - rho), rounded up, the longest head time
   ``B``        S + N H
   ===========  ===============================================================

The terms of per-bank mode are listed in the following table.

.. table:: Terms of the bound with per-bank refresh

   ===========  ===============================================================
   Term         Value
   ===========  ===============================================================
   ``R_f``      T_close + 2 + max(tRPpb + D, L) + max(0, tRFCpb - I,
                tPBR2PBR - I), from the tick that raises the debt to URGENT
                to the forced REFPB
   ``W``        R_f + max(tRRD + D, L), from that tick to the first cycle in
                which the head's ACT can be accepted
   ``R_c``      max(tPBR2PBR, T_close + max(tRPpb + D, L)) + L, the spacing of
                the REFPBs of a catch-up
   ``Y``        tRPpb + D + tRFCpb + W + G + S_act + S_col, a refresh of the
                head's own bank
   ``X_0``      2 S_pre + 2 (S_act + W + G) + 2 S_col + max(M, F) + Q
                + P (4 + L) + O + 3 R E_m + (2 n_r + 2) R E_m + W_u + 2 Y
                + G J
   ``rho``      G / I + Y / (8 I) + R (E_m + I) V + W_u / DRIFT_INTERVAL
   ``K``        (POSTPONE - URGENT + 2 + (R_f - R_c) / I) / (1 - R_c / I),
                rounded up, the REFPBs of a catch-up of one rank
   ``U``        R_f + (K - 1) R_c, the rank's ACT hold in a catch-up
   ``Z``        (POSTPONE + 16) (U_act + L + G) + ceil((POSTPONE + 16) / 8) Y
                + T_close + 8 + max(tRPpb + D, L) + tRFCab + L, a pull-in
   ``X``        U + tRFCpb + S_act + S_col + G K + ceil(K / 8) Y + 8 R E_m + Z
                + X_d
   ===========  ===============================================================

Per-bank refresh keeps the bound finite when ``I - W - G`` is at least one
cycle, ``R_c`` is below ``I`` and ``rho`` is below one, all at the quarter
rate with derating. This is the per-bank condition of the interface
specification's programming rule for TREFI.ALL_BANK. The terms of all-bank
mode are listed in the following table, where ``n(d)`` is the number of
REFABs of a burst that starts at a debt of ``d``.

.. table:: Terms of the bound with all-bank refresh

   ===========  ===============================================================
   Term         Value
   ===========  ===============================================================
   ``A_0``      T_close + 10 + max(tRPpb + D, L), from the tick that starts a
                burst to its first REFAB
   ``R_ab``     tRFCab + L, the spacing of the REFABs of a burst
   ``n(d)``     floor((d - 7 + (A_0 - R_ab) / I) / (8 - R_ab / I)) + 1
   ``n_b``      n(URGENT)
   ``W_ab``     A_0 + (n_b - 1) R_ab + tRFCab + L, the time a burst holds the
                rank
   ``P_ab``     W_ab + max(URGENT - 8, 1) I, the shortest time from one burst
                of a rank to its next
   ``C``        S_pre + S_act + S_col, a row miss that a burst restarts
   ``G_ab``     8 + n_b with two ranks and 0 with one, the other rank's burst
   ``X_0``      2 S_pre + 2 S_act + 2 S_col + max(M, F) + Q + P (4 + L) + O
                + 3 R E_m + (2 n_r + 2) R E_m + W_u + W_ab + G_ab + C
   ``rho``      (W_ab + G_ab + C) / P_ab + 2 R E_m V + W_u / DRIFT_INTERVAL
   ``K``        n(POSTPONE), the REFABs of the burst after a quiesce
   ``Z``        2 (A_0 + R_ab) + C, a pull-in
   ``X``        A_0 + K R_ab + tRFCab + L + C + G_ab' + 8 R E_m + Z + X_d,
                with G_ab' = 8 + K with two ranks and 0 with one
   ===========  ===============================================================

All-bank refresh keeps the bound finite when ``R_ab`` is below ``8 I`` and
``rho`` is below one. The function ``starvation_bound`` of
``dv/tb/pdm_tb/bound.py`` computes every term from the register values, and
the testbenches take their figures from it, and ``dv/tb/pdm_tb/starve.py``
computes them a second time from this description. The figures of the test
configuration are listed in the following table, computed by both with
SCHED_STARVE at its reset value of 1024, POSTPONE 56, URGENT 48, ECC off
(``F`` and ``Q`` zero), ``M`` of 14 cycles, derating counted and drift
tracking on at the reset values of DRIFT_INTERVAL (32768) and RUN (256),
with no late stop (``n_r`` of 1).
SP0 uses per-bank refresh and SP1 to SP3 all-bank refresh. With per-bank refresh SP1
to SP3 have no finite figure at the quarter rate, because ``I - W - G`` is
-5, -12 and -17 cycles with two ranks.

.. table:: Starvation bound of the test configuration (cycles)

   =====  =====  ========  ========  ========  ========  ========  ========
   Set    MT/s   Mode      ``B``     ``B``     ``B``     ``B``     ``X``
   point                   RATE_1X   RATE_1X   quarter   quarter   quarter
                           1 rank    2 ranks   1 rank    2 ranks   2 ranks
   =====  =====  ========  ========  ========  ========  ========  ========
   SP0    3200   per-bank  107,712   145,440   268,096   414,368   9,039
   SP1    1600   all-bank  78,528    83,872    130,144   143,264   1,884
   SP2    800    all-bank  70,560    77,376    129,824   153,760   1,502
   SP3    400    all-bank  74,880    87,680    211,904   370,752   1,325
   =====  =====  ========  ========  ========  ========  ========  ========

At SP0 the quarter rate leaves 4 cycles of each 48-cycle interval with two
ranks, and the catch-up after a quiesce is 60 REFPBs per rank (``K``), of which
9 pay the debt above URGENT and the rest the ticks that fall due meanwhile.
With DRIFT_EN clear the figures are those of the same functions with
tracking off (SP0 quarter rate with two ranks 364,736, SP3 343,008). The
figures are checked against both functions by ``make test`` (the model tests
of the bound and the scheduler unit bench's table case).

A run whose OSC_STOP is accepted late is dropped and the rank is measured
again at once, and after four late runs in a row the rank keeps its
correction until its next interval (interface specification, section
Oscillator and drift tracking). ``n_r`` is therefore at most 4 for each
time a rank falls due. At the quarter rate with two ranks the bound stays
finite up to an ``n_r`` of 27 at SP0, 183 at SP2 and 71 at SP3, and at SP1
for every ``n_r`` up to 200. Both calculators give these limits (model
tests of ``make test``), so the bound is finite at every set point for
every ``n_r`` that the tracker allows.

A switch requested during the WR hold after a timing load waits for the
hold to end before its slot write (interface specification, Switch
sequence). Traffic runs during that wait and the hold is the ``X_d`` of the
quiesce before it, so the wait adds no term. A held WR turns the bus only
when no read can move and never against the head, so the direction rule of
the steps below is unchanged.

A correction that reaches LIMIT stops every WR of both channels until the
next timing load or a STALE clear by software. The bound does not count
this hold, and it holds across a drift limit only when software answers the
interrupt with a retraining or a switch, which then counts as a quiesce.

The bound follows from these steps.

#. An entry ``E`` is urgent ``S`` counted cycles after admission. Every older
   entry was admitted earlier and counts in the same cycles, so it is urgent
   no later than ``E``.
#. Blockers are older than the entry they block. The oldest urgent entry
   therefore has no blocker, and at most ``N - 1`` entries precede ``E`` in
   the urgent order.
#. From its third cycle as head, no other entry has a command accepted to the
   head's bank, and every accepted column command has the head's direction.
   From the third cycle in which the head hits its row with its WR not held,
   every column command of another entry goes to the head's rank. It places
   on the head only the tCCD that it also places on the next command of its
   own rank, so the head's candidate is formed no later than theirs.
   The head's candidate wins stage 2 whenever it is formed, except against a
   refresh PRE and against a row command of an older urgent entry that waits
   for its merge report or its beats, and once presented it is held. An entry
   needs at most a PRE, an ACT and a column command, and an RMW a second
   column command after its merge wait ``M``. While an RMW waits for its merge
   report it is not the head, so a younger urgent entry of its bank can close
   its row, and the RMW then needs a second PRE and ACT before its WR. That
   gives at most six steps, two of each command. A step waits for its spacing
   ``T_x`` and ``L`` cycles of loop, and each of the at most three commands
   already in the loop adds the rule it places on the head's command and
   another ``L``, which gives ``S_x``. No command of another entry reaches the
   head's bank, so a PRE step adds only the loop.
#. A fill frees the lines that wait on it at its ``ecc_fill_done_valid``,
   ``F`` cycles after its RD, so its time as head ends within ``F`` of its
   last command. A write-back can issue only after its copy, within ``Q`` of
   its admission.
#. With per-bank refresh, refresh that the debt does not force yields from
   the cycle after ``sched_head_valid`` rises, so at most one REFPB to the
   head's rank is accepted that was not forced. Each forced REFPB follows the
   tick that raised the debt to URGENT within ``R_f``, and the rank's ACT
   hold lifts with it, so the head's ACT can be accepted from ``W`` after the
   tick until the next tick. ``I - W - G`` of at least one cycle leaves a slot
   in every interval, which bounds an ACT step by ``S_act + W + G``. The
   head's bank is busy, so refresh takes it last in a round, and at most one
   forced REFPB in eight, plus the one not forced and the last of a partial
   round, refreshes it and costs ``Y``.
#. With all-bank refresh, a burst holds every bank of the rank for at most
   ``W_ab``, at most once in ``P_ab``, and it can close the head's row, which
   restarts a row miss ``C``. The other rank's burst takes ``G_ab`` slots.
#. Refresh of the other rank takes at most ``G`` slots per interval and ``G
   J`` ahead of its ticks, each costing the held head one cycle. An MRR or a
   ZQ command costs the head ``E_m``, and in per-bank mode it can delay one
   forced REFPB of the head's rank out of its interval, which costs one more
   interval. A rank has ``V`` of them per cycle, plus one MRR and one pair of
   ZQ commands already due. Drift tracking adds to ``V`` the OSC_START and
   OSC_STOP of each run and the two MRRs of each rank's measurement, and one
   measurement of each rank already due. Tracker commands are taken ahead of
   the scheduler's, so each costs the head ``E_m`` as a refresh MRR does. Each measurement opens an update window on its rank,
   which holds a head WR for at most ``W_u`` once per DRIFT_INTERVAL.
#. A column hold withdraws the head's command for as long as it lasts, and
   the pick then needs ``L`` cycles to present it again. A copy lasts four
   beats, and copies chain through the active and the waiting slot of the
   ECC unit. ``ecc_col_hold`` withdraws the head only when it is an ECC RD,
   and ``ecc_copy_lines`` only when its own line is being copied. A copy
   starts at a write-back admission, which needs a dirty victim, and
   victims are never pinned lines. While an ECC RD is head every accepted
   column command is a RD, so no line turns dirty except by the sector
   writes of WRs accepted before the head time, at most one for each entry.
   Each of the 64 lines is therefore copied at most once in the head time,
   plus once for each such write, which gives ``P`` copies and at most
   ``P (4 + L)`` withdrawn cycles. A head WR or fill RD is withdrawn only
   by the one copy of the victim its line replaced. An older urgent entry
   that waits for its merge report or its beats needs at most a PRE and an
   ACT on another bank, which gives ``O``.
#. A quiesce adds ``X`` once: its pull-in ``Z``, the sequencer's MRWs beside
   traffic (at most eight per rank), the catch-up after it, and with drift
   tracking the WR hold ``X_d`` until each rank has been measured at the new
   set point. A session or a switch ends with the debt at most POSTPONE, so
   per-bank refresh is
   forced for ``K`` REFPBs per rank, at least POSTPONE - URGENT + 1 of them,
   while the rank's ACT hold lasts at most ``U``. A catch-up of eight or more
   REFPBs also refreshes the head's bank, ``ceil(K / 8)`` times. In all-bank
   mode the catch-up is one burst of ``K`` REFABs.
#. The refresh costs of steps 5 to 7 grow with the head time, by ``rho`` per
   cycle, and every other term is fixed, so ``H = X_0 + rho H``. Each entry
   ahead of ``E`` is head for at most ``H`` cycles, and so is ``E``, which
   gives ``B = S + N H``.

The bound rests on the assumptions listed in the following table, and on no
others. Each is a bounded-response property of the unit that drives the
signal, and a formal proof of the bound must assume exactly these of the
scheduler's free inputs.

.. table:: Assumptions of the starvation bound

   ======================================  ===========================================
   Input, driven by                        Assumption
   ======================================  ===========================================
   ``fsw_traffic_en``, ``pdm_fsw``         cycles with it low, and the two
                                           cycles after each rise, are not
                                           counted
   ``dfi_sched_accept``, ``pdm_dfi``       high in every cycle in which
                                           ``sched_cmd_valid`` is high, except a
                                           cycle in which a sequencer command,
                                           a refresh command marked
                                           ``ref_cmd_urgent`` or a tracker
                                           command is accepted. The tracker
                                           presents OSC_START, OSC_STOP and two
                                           MRRs per rank in use in every
                                           INTERVAL, and one more OSC_START and
                                           OSC_STOP for each stop that was late
   ``dfi_wr_hold``, ``pdm_dfi``            a rank's WRs are held for at most
                                           WL + 6 cycles from each update
                                           window request, one per rank in every
                                           INTERVAL, after a switch until the
                                           rank's first measurement, and after
                                           a drift limit until a timing load or
                                           a software write of STALE
   ``tim_*_ready``, ``pdm_timing``         a permit cleared by an accepted
                                           command is set again within that
                                           command's spacing ``T_x``, and stays
                                           set until the next command that
                                           clears it
   ``ref_block``, ``pdm_refresh``          from the second cycle of
                                           ``sched_head_valid`` with
                                           ``sched_head_rank`` = r, no bank of
                                           rank r is held unless its refresh is
                                           forced, and a held bank is released
                                           at its REFPB, or at the REFAB of an
                                           all-bank burst
   REFPB and REFAB of the rank,            from the second cycle of
   ``pdm_refresh``                         ``sched_head_valid`` with
                                           ``sched_head_rank`` = r, every REFPB of
                                           rank r is forced. In per-bank mode a
                                           forced REFPB follows the tick that
                                           raised the debt to URGENT within
                                           ``R_f``, at most one per interval
                                           once a catch-up of at most ``K``
                                           REFPBs after a quiesce has ended. In
                                           all-bank mode no REFPB is issued, a
                                           burst starts at URGENT, holds the
                                           rank for at most ``W_ab`` and leaves
                                           the debt below eight
   ``ref_urgent``, ``pdm_refresh``         a rank's ACT hold lifts at the REFPB
                                           or REFAB that takes its debt below
                                           URGENT, within ``R_f`` of the tick
                                           that raised it, within ``U`` after a
                                           quiesce in per-bank mode and within
                                           ``W_ab`` in all-bank mode
   refresh commands of the other rank,     at most ``G`` in any interval and
   ``pdm_refresh``                         ``G J`` more in any window, each a PRE
                                           of a held bank, a REFPB or a REFAB
   MRR, ZQSTART, ZQLATCH,                  at most one MRR per rank in
   ``pdm_refresh``                         MR4_INTERVAL cycles and one ZQSTART and
                                           ZQLATCH per rank in ZQ_INTERVAL cycles
   sequencer commands beside traffic,      at most eight MRWs per rank in one
   ``pdm_fsw``                             quiesce
   ``dfi_merge_valid``, ``pdm_dfi``        within ``M`` of the RD
   ``ecc_fill_done_valid``, ``pdm_ecc``    within ``F`` of the fill's RD
   ``ecc_copy_done_valid``, ``pdm_ecc``    within ``Q`` of the write-back's
                                           admission
   ``ecc_col_hold``, ``ecc_copy_lines``,   withdraw a presented column command for
   ``pdm_ecc``                             at most ``Q`` cycles at a time, and
                                           the head's command for at most ``4 P``
                                           cycles within one head time
   ``drift_cmd_valid``, ``pdm_dqdrift``    one measurement per rank in
                                           DRIFT_INTERVAL cycles of at most
                                           ``n_r`` runs (OSC_START and OSC_STOP
                                           each), then MRR of OSC_LO and OSC_HI,
                                           every command taken ahead of the
                                           scheduler
   ``dfi_wr_hold``, ``pdm_dfi``            WRs to a rank held for at most
                                           ``W_u`` - L from an update request,
                                           and after a switch until the rank's
                                           first measurement has set its
                                           correction
   ======================================  ===========================================

Step 5 to step 7 and step 9 assume the refresh engine behaviour of the
interface specification's Refresh section, ``M`` and ``F`` depend on the read
latency of the PHY, and ``Q`` on the copy queue of the ECC unit. The drift
rows follow the revised tracker of the interface specification (section DQ
training and drift tracking), which takes its commands ahead of the
scheduler's, and whose scheduler picks no WR of a held rank. Until that
revision is in the RTL, tracker commands are taken only in cycles that no
other source takes, a scheduler that offers another command in every cycle
can put off OSC_STOP without limit, and ``X_d`` has no finite value. ``W_u`` follows the update window of the same section: the last beat of a WR accepted before the request is on the
PHY WL + 4 cycles after its accept, the delay changes two cycles later, and
WRs resume in the next cycle. Which of these assumptions are proven is given in section "Proofs of the bound" below.
The unit bench checks its waits in Python against an earlier and smaller form
of the bound, with one PRE and one ACT per entry and without ``F``, ``Q``, the
refresh and maintenance terms and the terms of older urgent entries
(Verification section). It also loads the bound checker with ``B`` of its own
registers at the quarter rate with derating, two ranks, per-bank refresh and
the per-bank interval, MR4 and ZQ intervals of SP0. The entry bookkeeping it
relies on, that every admitted entry is held once and freed once after its
final command, is proven by ``make formal``.

An aged scrub is granted within ``G`` cycles of its ``arb_scrub_aged``,
not counting cycles with ``fsw_traffic_en`` or ``ecc_room`` low and with no
ECC flush in progress. The terms are listed in the following table.

.. table:: Terms of the aged scrub grant bound

   ===========  ===============================================================
   Term         Value
   ===========  ===============================================================
   ``B``        the starvation bound above
   ``F``        longest time from a fill's RD to its ``ecc_fill_done_valid``
   ``W``        longest time from a WR accept to its ``dfi_wr_done_valid``
   ``C``        8, the channel entries
   ``G``        B + max(F, M, W) + C + 4
   ===========  ===============================================================

Two cycles after the flag rises no further channel line is admitted. Every
channel line then left issues its final command within ``B`` cycles of its
admission and frees at its fill done, merge report or write done, each of
which can slip by one cycle for every other channel entry returning in the
same cycle. The four cycles cover the line still arriving, the registered
credit and the cycle after a credit shown.

Proofs of the bound
-------------------

The bound is proven as a chain of bounded-response links, each small enough
for k-induction or PDR at small sizes, rather than as one end-to-end
property. The links, their proofs in ``make formal`` and what is left
unproven are listed in the following table.

.. table:: Links of the starvation bound

   =====  ==============================================  ========================  ================  ======================
   Step   Link                                            Proof                     Unit              Kind
   =====  ==============================================  ========================  ================  ======================
   1, 2   urgency within SCHED_STARVE in age order,       ``sched_starve``          ``pdm_sched``     unbounded (k 5)
          blockers older
   3      head as defined, its bank and bus direction     ``sched_head``            ``pdm_sched``     unbounded (k 5)
          kept, the other rank's column commands kept
          off while it hits its row with its WR not
          held, its candidate once its permit is up
          (none for a held WR), its stage 2 win, and it
          gives way two cycles after its final command
   3      head's command accepted within 12 counted       ``sched_head_step``       ``pdm_sched``     unbounded (k 11)
          cycles of a cycle in which its permit is up,
          with no count while the WR it needs is held
   3      a permit rises within the longest rule from     ``timing``                ``pdm_timing``    unbounded (k 10)
          the last command that clears it, is never up
          before the shortest, and falls only after such
          a command
   4      merge, fill and copy latencies ``M``, ``F``     none                      ``pdm_dfi``,      not proven
          and ``Q``                                                                 ``pdm_ecc``
   5      no bank of the head's rank held from the        ``refresh``               ``pdm_refresh``   unbounded (abc pdr)
          second cycle of its wait unless forced, at
          most one REFPB not forced in one wait, none
          from its fourth cycle
   5, 6   debt of a rank within POSTPONE while traffic    ``refresh_debt``          ``pdm_refresh``   unbounded (abc pdr)
          runs, without a quiesce
   5, 6   the same across quiesces that end at POSTPONE   ``refresh_debt_quiesce``  ``pdm_refresh``   bounded, fails in
                                                                                                      frame 111 (known
                                                                                                      issue)
   5, 6   the registered ACT hold equals the URGENT       ``refresh_level``         ``pdm_refresh``   unbounded (k 2)
          compare of the present debt while URGENT is
          unchanged
   5      under the ACT hold in per-bank mode, the        ``refresh_hold``          ``pdm_refresh``   unbounded (abc pdr)
          engine's own share of a step within 3 cycles
   5      per-bank ACT hold step, the forced REFPB        ``refresh_hold_step``     ``pdm_refresh``   bounded, 100 cycles
          within 2 T_close + T_permit + 5 cycles of                                                   (abc bmc3)
          the hold or of the last forced command
   6      the step and engine share for the REFABs of an  ``refresh_hold_ab``       ``pdm_refresh``   unbounded (abc pdr)
          all-bank burst
   5, 6   a held bank closed within T_close of its hold   none                      ``pdm_sched``     not proven, assumed
          under the ACT hold                                                                          by ``refresh_hold``
   5, 6   ``R_f``, ``R_c`` and ``U`` at the set point     none                      ``pdm_refresh``   argued from
          timing, the catch-up after a quiesce, ``W_ab``                                              ``refresh_hold``
          with more than one REFAB, and ``P_ab``
   7, 9   forced refresh of a rank within its ticks plus  ``refresh``               ``pdm_refresh``   unbounded (abc pdr),
          POSTPONE - URGENT + 1                                                                       while the debt is
                                                                                                      within POSTPONE
   7      an MRR of a rank only after an MR4 due since    ``refresh_maint``         ``pdm_refresh``   unbounded (abc pdr)
          its last MRR, a ZQSTART only on a ZQ due not
          yet spent, a ZQLATCH only after a ZQSTART
          (``V``)
   7, 9   drift tracking commands and the length of WR    none                      ``pdm_dqdrift``,  not proven
          holds (``V``, ``W_u``, ``X_d``)                                           ``pdm_dfi``
   8      every victim copy owed by a sector write since  ``ecc_tags_copy``         ``pdm_ecc_tags``  unbounded (k 3)
          the line's last copy, eviction or invalidation
   8      at most ``P`` victim copies within one head     none                      ``pdm_ecc_tags``  not proven
          time
   10     the bound ``B``                                 none                      ``pdm_sched``     not proven, simulation
                                                                                                      only
   =====  ==============================================  ========================  ================  ======================

The scheduler proofs run on four entries (two host, two channel) with one rank
bit, one bank bit, one row bit and one column bit, SCHED_STARVE at most 3, and
merge, fill and copy latencies of 2. Each rank's ``dfi_wr_hold`` bit is a free
input in every cycle of every scheduler proof, the no-loss and withdrawal
proofs included. The proofs therefore hold for every WR hold that the
interface specification allows, the unbounded hold after a drift limit among
them, and they assume no bound on a hold. A held WR is exempt only where the
pick exempts it. It forms no column candidate, and while the head's WR is held
the other rank's column commands are not kept off. The cover run
``sched_head_reach`` reaches a held WR that misses its row and turns the bus
from reads when no read can move, has its ACT accepted during the hold, and
has its WR accepted after the hold. The proofs run on the scheduler with the
held head command, which no harness asserts by itself. The step proof relies
on it only through the design. Because every rule has one spacing in these
proofs, tCCD is never below tRTRS there, and the step proof alone would not
show a head passed over by column commands of the other rank. That case rests
on the rank mask that ``sched_head`` proves and is run in simulation by the
unit case ``head_rank_pass``. The timing permits of these proofs are free
inputs under the permit contract that ``timing`` proves on ``pdm_timing``,
with every rule given one spacing, so that a permit is low for at most 2
cycles after a command that clears it. At one spacing the contract's floor and
rise coincide, and the permits are exactly those of the timing engine with
every spacing register at 5 and no derating. ``timing`` itself runs on the
whole engine with every spacing register at most 7 and DERATE at most 3,
commands of every kind (MPC commands of every operation among them) to every
bank, and the permits of bank 0 of each rank, which stand for the other banks
because every bank is the same logic.
Its rise is measured from the last command that clears the permit and
reaches the longest rule that holds the permit back, with DERATE added to
the derated rules. That is ``T_x`` of the terms table for a command of the
scheduler, and for an MRR, MRW, ZQLATCH or REFAB it is the rule that ``E_m``
or the refresh terms already charge. An MPC is timed as the RD, WR or MRW of
its operation, and the terms above do not count the OSC_START and OSC_STOP
commands of drift tracking.

The head step is counted in counted cycles from the first cycle in which the
head, in its third cycle as head, has the permit of the command it needs
(RD or WR on a hit, ACT on a closed bank, PRE on a miss). The count ends when
that command is accepted and in every cycle that the bound charges to
another step: a refresh hold of the head's bank or rank, a refresh command
in the slot, a pick withdrawn because refresh claimed its bank or rank after
it was made (steps 5 to 7), a WR hold of the head's rank while the head
needs its WR (step 7), a column hold that withdraws the head's command and a
command of an older urgent entry (step 8), and an uncounted cycle. The
count never exceeds 12 at the harness figures, well below ``S_x`` with every
spacing register at 5 (21 cycles for a PRE and 36 for an ACT or a column
command). The step proof says nothing of how often these cycles recur,
which is what steps 5 to 8 bound. It drops the starvation harness's limits
on refresh holds, completions and column holds, because every cycle they
govern ends its count. Its assumptions on its free inputs are therefore the
permit contract of ``timing``, the harness's rule that refresh commands come
only for a held bank or an urgent rank, which the refresh checker asserts in
simulation only, and the PHY accept, which is read from ``pdm_dfi``. On the
scheduler before the held head command the same run without the limits was
stopped undecided after six minutes, and only the run with them passed.

The refresh proof runs on the whole refresh engine with two ranks, TREFI of 2
to 7 cycles, POSTPONE at most 15, URGENT at least eight below it, either
refresh mode, free head signals, a free refresh hold-off and free traffic
stops, and with MR4 polling, ZQ calibration, pull-in, the sequencer port and
frequency windows off. Only the scheduler's ACT, RD, WR and PRE share the
slot, and an urgent refresh command is taken ahead of them. Three properties
are proven for each rank.

* The forced REFPB and REFAB commands within any window are at most the
  rank's ticks within the window plus POSTPONE - URGENT + 1. This is proven
  as a bucket in which each forced command spends one credit and each tick
  returns one, while the rank's debt has not exceeded POSTPONE. The free
  permits of this harness can keep refresh back for good, so the debt limit
  is proven in the hold harness below, with permits that rise, and is
  asserted in simulation (``a_debt_postpone_rank0``,
  ``a_debt_postpone_rank1``).
* From the second cycle of a wait of the head on the rank, the rank holds no
  bank unless its debt forced refresh in the cycle before.
* In one wait of the head on the rank, at most one REFPB or REFAB of the rank
  is accepted that is not forced, and none from the fourth cycle of
  ``sched_head_valid`` on. It is picked in the cycle before the wait or in
  its first cycle, before the yield is registered, and a cover trace has it
  accepted in the second cycle of ``sched_head_valid``. The row of the
  assumptions table that asks every REFPB from the second cycle on to be
  forced therefore holds only from the fourth. Step 5 counts this one
  REFPB.

The REFAB fallback of per-bank mode starts four below POSTPONE and a tick
comes at least every 7 cycles at these sizes, so the forced commands that the
engine really issues between ticks stay several short of POSTPONE - URGENT +
1. By this argument a forced level one below URGENT breaks no assertion at
these sizes, and a PDR run on that planted fault was stopped undecided
(Verification section).

The hold harness runs the whole refresh engine with one rank, URGENT at
least eight below POSTPONE, a free head signal, traffic on from the
set-point load, and no hold-off, MR4 polling, ZQ calibration, pull-in,
sequencer port or frequency window. It reads the ACT hold as the compare of
the present debt with URGENT, which ``refresh_level`` proves equal to the
engine's registered hold while URGENT is unchanged, as the harness keeps it. The debt proof (``refresh_debt``) and
the cover run take TREFI of 12 to 15 cycles, POSTPONE at most 15 and either
refresh mode.
The scheduler opens rows in banks 0 and 1 only, so at most two held banks
wait for their PRE. The harness states the scheduler's half of the link and
the permits as assumptions, which are listed in the following table with the
harness figures T_close and T_permit.

.. table:: Assumptions of the hold proofs

   =======================  ====================================================
   Input                    Assumption
   =======================  ====================================================
   scheduler ACT            only to a closed bank of banks 0 and 1 that is not
                            held, and never while the rank has its ACT hold
   scheduler RD, WR, PRE    only to an open bank, and no RD or WR to a held
                            bank under the ACT hold
   scheduler PRE of a       under the ACT hold, a held open bank gets its PRE
   held bank                within T_close (2) counted cycles of being held or
                            of the last such PRE, not counting cycles that
                            refresh takes
   ``tim_refpb_ready``      never up on an open bank, and up on a closed bank
                            once T_permit (2) cycles have passed since the last
                            command to the bank and the rank's last refresh
                            command
   ``tim_refab_ready``      never up with a bank open, and up when every bank
                            is closed and T_permit has passed as above
   =======================  ====================================================

The first two rows are the withdrawal of ``pdm_sched`` (an ACT blocked by
``ref_block`` or ``ref_urgent``, a hit on a held bank of an urgent rank) and
its row rules, read from its RTL and not proven. The permit rows are the
contract that ``timing`` proves, taken with every rule at one spacing. The
row on the PRE of a held bank is the scheduler's half of ``R_f`` and is not
proven, so every hold proof holds only under it. Under these
assumptions ``refresh_debt`` proves that the debt never exceeds POSTPONE. The
step runs take that limit as an assumption and check two properties.

* Step. The counted cycles of an ACT hold since it rose or since the rank's
  last REFPB or REFAB never exceed 2 T_close + T_permit + 5 (11 cycles). The
  figure is two held banks closed one after the other, the permit, and the
  cycle of the choice and two pick stages to the presented command. The
  cover run reaches it, so the figure is exact at its sizes.
* Engine share. The cycles of a step in which every held bank is closed,
  its permit is up and no command of the rank that masks refresh was
  accepted in the cycle or the one before never exceed 3, counted from the
  hold, the last forced command or the last masking accept. This is the
  property that the refresh checker asserts as ``a_hold_engine_step`` for
  both ranks in simulation, where the permits and bank closes are those of
  the unit bench.

``refresh_hold`` and ``refresh_hold_step`` run per-bank mode and
``refresh_hold_ab`` all-bank mode, each at TREFI 12 and POSTPONE at most 11,
where every all-bank burst is one REFAB. The per-bank step is a bounded run
of 100 cycles from reset. PDR left it undecided after 15 minutes at TREFI 12
to 15, 8 minutes at TREFI 12 and 7 minutes at TREFI 10 with POSTPONE at most
9, and k-induction to depth 24 failed its induction step with and without
lemmas on the open banks and the tick count. The engine share of the same
harness is proven unbounded in seconds.

With a quiesce allowed whenever the debt is below POSTPONE, the debt harness
finds the debt one above POSTPONE. The channel is handed back at POSTPONE, the
first forced command is the fallback REFAB, which waits for two PREs and its
permit, and a tick falls due meanwhile. PDR found this at TREFI 12 to 15, and
``make formal`` keeps it as a known issue (``refresh_debt_quiesce``, a
bounded run at TREFI 12 and POSTPONE 8 that fails in frame 111), which does
not fail the target. The specification's end
of a quiesce at a debt of at most POSTPONE therefore does not keep the debt
within POSTPONE, and the catch-up term ``K`` already counts the ticks that
fall due meanwhile. ``R_f``, ``R_c`` and ``U`` at the timing of a set point,
the catch-up after a quiesce, bursts of more than one REFAB and ``P_ab`` are
argued from the step bound and the debt arithmetic, not proven.

The maintenance proof (``refresh_maint``) runs on the whole engine with two
ranks, MR4_INTERVAL and ZQ_INTERVAL of at most 7 cycles, refresh on or off,
free MRR responses, permits and traffic stops, and the slot of the refresh
proof. It proves for each rank that an MRR is accepted only after an MR4 due
since the rank's last MRR, that a ZQSTART is accepted only on a ZQ due not yet
spent (at most two wait, one taken and one pending), and that a ZQLATCH
follows a ZQSTART since the last ZQLATCH. A rank therefore has at most one
MRR per MR4_INTERVAL and one ZQ pair per ZQ_INTERVAL, plus those already due,
which is ``V`` without the drift tracking commands. The refresh checker
asserts the same three properties in simulation. The commands and WR holds
of drift tracking are not proven.

The links without a proof are argued only. The copy count of step 8 is proven in part on the ECC line cache (``ecc_tags_copy``):
every victim copy is owed by a sector write to its line since the line's
last copy, eviction or invalidation, so the copies started within any window
are at most the lines owing a copy at its start (at most 16) plus the sector
writes within it. The rest of ``P``, that no line turns dirty while an ECC RD
is head except by the sector writes of WRs accepted before, depends on the
scheduler's column traffic and is argued only. The PHY accept of the
assumptions table is read from ``pdm_dfi`` and not proven. The end-to-end
bound ``B`` is checked in simulation only (``a_starve_bound``, with the full
figure of the running set point where the bench loads it). The starvation
harness also asserts a bound at its own figures (``a_sched_starve``), but
that assertion uses the earlier form of the bound and no engine closed it
within the time-out, so it is left out of ``make formal``. The harnesses
count only cycles with the enable high in that cycle and the two before it.

Timing engine
=============

The engine copies the 22 eight-bit timing registers and tZQCAL on
``fsw_tim_load`` and works only from the copy. A spacing rule of value ``T``
is a down-counter loaded at accept with ``T - 4`` (zero when ``T`` is 4 or
less) and ready when it reads zero. A ready bit seen in cycle ``c`` is
registered from the counters of cycle ``c-1``, so it covers the commands
accepted up to ``c-2`` and is set when a command accepted in ``c+2`` meets
every rule against them. A reload never shortens a running count. The load
values are registered from the copy, so no command may be accepted in the
cycle after ``fsw_tim_load``.

Derating adds DERATE to tRCD, tRAS, tRPpb, tRPab, tRRD and tRC for the
spacings that start while ``ref_derate`` is high. The plain and derated load
values are both held in flops, so ``ref_derate`` only steers a mux at accept.

The counters are listed in the following table.

.. table:: Spacing counters

   ========  =============  ====================================  ===================
   Rule      Instances      Loaded by                             Holds back
   ========  =============  ====================================  ===================
   tRCD      per bank       ACT                                   RD, WR
   tRPpb     per bank       PRE                                   ACT, REFPB
   tRAS      per bank       ACT                                   PRE, PREA
   tRC       per bank       ACT                                   ACT
   tRTP      per bank       RD                                    PRE, PREA
   tWRPRE    per bank       WR                                    PRE, PREA
   tRFCpb    per bank       REFPB                                 ACT, REFPB
   tRRD      per bank       ACT or REFPB to another bank of rank  ACT, REFPB
   tPBR2PBR  per bank       REFPB to another bank of rank         REFPB
   tRPab     per rank       PREA                                  ACT, REFPB, REFAB
   tFAW      4 per rank     ACT, in turn                          ACT
   tCCD      2 per rank     RD or MRR, and WR                     RD and MRR, WR
   tRTRS     2 per rank     RD or MRR, and WR, of the other rank  RD and MRR, WR
   tWTR      per rank       WR                                    RD, MRR
   tWTRR     per rank       WR of the other rank                  RD, MRR
   tRFCab    per rank       REFAB                                 every command
   tMRW      per rank       MRW                                   MRW
   tMRD      per rank       MRW                                   every other command
   tMRR      per rank       MRR                                   every command
   tZQLAT    per rank       ZQLATCH                               every command
   tZQCAL    per rank       ZQSTART                               ZQLATCH
   tRTW      per channel    RD or MRR                             WR
   ========  =============  ====================================  ===================

The ready vectors also carry bank state as of ``c-2``: ACT and REFPB need a
closed bank, PRE, RD and WR an open one, and REFAB every bank of the rank
closed. ``tim_mr_ready`` is set when MRW and ZQSTART are both legal, and
``tim_zql_ready`` adds tZQCAL. ``tim_osc_ready`` takes the rules of an
MRW without tMRD, for OSC_START and OSC_STOP. ``tim_bank_open`` and
``tim_bank_row`` cover the commands accepted up to ``c-1``.

Verification
============

The bound checkers assert the entry and hazard invariants in
``pdm_sched_checker`` and every rule of the command spacing table at every
accepted command in ``pdm_timing_checker``, which also asserts that each
ready vector equals the legality it defines, computed from its own command
history. The unit testbench joins both units as the channel does and checks
spacing, bank state, hazard order, entries, the starvation bound and the
column rate with its own Python model. The scheduler checker also asserts
that every issued command names an entry that has held the same admission
since its candidate registered (``a_issue_same_admission``), and that no ACT
is issued to a rank whose ``ref_urgent`` bit is high and no RD or WR to a
bank of that rank in ``ref_block`` (``a_no_act_urgent_rank``,
``a_no_hit_held_urgent``), and no WR of a rank whose ``dfi_wr_hold`` bit is
high is presented (``a_no_wr_held_rank``).

The unit tests are listed in the following table. Every test runs every
check and ends with a drain under a cycle watchdog.

.. table:: Unit tests

   ========================  ============================================================
   Test                      Stimulus
   ========================  ============================================================
   random_plain              READ, WRITE and RMW in 3 to 2 to 1, three rows per bank
   random_mixed              as random_plain, with stolen MRR, MRW, PREA, REFAB, ZQSTART
                             and ZQLATCH slots, per-bank refresh through ``ref_block``,
                             derating toggles and traffic stops
   random_mpc_osc            as random_mixed, with stolen MPC OSC_START and OSC_STOP
                             slots and the rank of the MPC permits changing
   random_urgent             as random_mixed with SCHED_STARVE = 96
   refresh_race              ``ref_block`` raised on the bank of an ACT already picked,
                             in the cycle it is presented
   hazard_pool               six lines shared by every kind, with the competing source
   page_hit_rate             streaming RD, then WR, to open rows of one and four banks
   dr1_window                a read or a write admitted in each cycle after a WR to
                             the same line, then back-to-back streams around the WR
   dr2_pipeline              a blocking line, then five same-line lines back to back
                             at each delay from 0 to 13 cycles
   starvation                a row miss and writes behind a stream of read hits, run
                             for longer than the bound, SCHED_STARVE = 64
   mixed_throughput          sequential lines, two writes to one read, 20,000 cycles
   mixed_throughput_seeds    the same from three further seeds
   register_copy             a new register set loaded while quiet, then other values
                             left on the register inputs
   urgent_refresh_bound      rank 0's refresh made urgent on one held bank again and
                             again, under row misses on every bank of the rank, hits on
                             the held bank and rank 1 reads, with both register sets
   dr19_held_head_steals     row misses on both ranks with derating on and
                             SCHED_STARVE = 24, a REFPB to another bank or to the
                             head's bank, an MRW or an MRR of either rank taking the
                             slot in each of the first three cycles of every hold of
                             the head's command
   wr_hold_ranks             READ, WRITE and RMW in 3 to 3 to 1 on eight rows per bank,
                             with ``dfi_wr_hold`` of each rank raised for 2 to 13 or 100
                             to 699 cycles at a time, no WR of a held rank accepted and
                             at least 50 each of its RD, ACT and PRE accepted
   head_rank_pass            a row-hit RD of rank 0 behind a stream of row-hit RDs to
                             rank 1 with tCCD 4 and tRTRS 5, SCHED_STARVE = 64, at least
                             16 of them ahead of it and its RD within S_col + 2 cycles
                             of its first cycle as head
   wr_hold_opens_rows        four WRITEs to closed banks of both ranks with
                             ``dfi_wr_hold`` high on both, every row open and no WR
                             accepted within 400 cycles, a RD queued then accepted,
                             and every WR within 60 cycles of the hold's end
   ========================  ============================================================

The ECC tests drive the ECC unit side from the testbench, which acts as a
cache that fills missed lines, names pending fills and evicts dirty victims.
It raises ``ecc_col_hold`` in the four cycles after each write-back and
returns its ``ecc_copy_done`` one cycle later. It drives ``ecc_copy_lines``
with the cache line of each write-back in those cycles and with random masks
in random windows of 2 to 12 cycles. Beyond the checks above, the
testbench checks that no line offers a command before its fills are done, that
a write-back offers none before its copy is done, that no RD of a line that
uses ECC is accepted under the hold, and that no WR of a line that uses ECC
is accepted while its cache line is set in ``ecc_copy_lines``. It also checks the command ECC
fields, the age order and blocker bits of every admission, and that a credit
shown high had ``ecc_room`` and the pool room of the needs table in the cycle
before. The ECC tests are listed in the following table.

.. table:: Unit tests with ECC on

   ========================  ============================================================
   Test                      Stimulus
   ========================  ============================================================
   ecc_three_admission       a write-back alone, then an RMW admitted with a fill of the
                             same ECC line and a partial write-back in one cycle
   ecc_fill_wait             a read with a fill and a read waiting on it, the fill's
                             done held for 200 cycles after its RD
   ecc_dr13_fill_reuse       fill F issues its RD and is held, fill G is admitted and a
                             read waits on G, F's done comes 300 cycles before G's
   ecc_write_back            a full and a partial write-back with the copy done held
                             for 40 cycles
   ecc_flush                 40 write-backs admitted alone
   ecc_col_hold              random traffic with random holds and copy-line masks of 2
                             to 12 cycles, WRs of other lines accepted under the hold
   ecc_credits               every line with a fill and a write-back, fills returning
                             80 to 160 cycles after their RD, ``ecc_room`` drops, and
                             writes credited while reads are not
   ecc_dr8_crossed_fills     reads of banks 0 and 4 of one rank, whose fills lie in the
                             other bank, SCHED_STARVE = 16
   ecc_random                as random_mixed with ECC on, holds and ``ecc_room`` drops
   ========================  ============================================================

The scrub tests offer scrubs below the host lines, as the arbiter does, and a
scrub that has waited 64 cycles ahead of them. The testbench chooses for each
scrub whether its merge report has a corrected word. Beyond the checks above,
it checks that a scrub takes a channel entry, never shares the queue with
another scrub, issues a WR exactly when its merge report has the flag, and is
freed at its merge report otherwise. It checks that ``sched_ready_scrub`` had
ECC on, ``ecc_room``, no scrub held or still to arrive, and the pool room of
the needs table in the cycle before, and it judges the host credits with a
scrub still to arrive by its need. The scrub tests are listed in the
following table.

.. table:: Unit tests with scrubs

   ========================  ============================================================
   Test                      Stimulus
   ========================  ============================================================
   scrub_clean_frees         a scrub without a corrected word, then a host write of the
                             same line
   scrub_fixed_writes        a scrub with a corrected word, then a read of the same line
   scrub_host_race           a scrub and a host write of one line in both orders, with
                             both merge outcomes
   scrub_credit_full_pool    40 RMWs (more than the merge lines), every line with a fill
                             and a write-back, fills returning 60 to 140 cycles after
                             their RD, a scrub on offer in every cycle
   scrub_random              as ecc_random with a scrub on offer in every cycle
   scrub_free_after_pick     clean scrubs on two banks whose rows host reads close, the
                             merge report often brought forward to the cycle after the
                             scrub forms an ACT or PRE candidate
   scrub_ecc_off             30 scrubs, ECC turned off at a random cycle after each
                             drain and on again before the next
   ========================  ============================================================

The scrub tests drive ``arb_scrub_aged`` as the arbiter does and check in
every aged wait that the grant comes within ``G``, and the bound checker
asserts the credit hold (``a_scrub_aged_hold``). The results of
``scrub_credit_full_pool`` and ``scrub_random`` are listed in the following
table, measured by the run of ``dv/unit/sched/test_sched.py`` that
``make test`` also makes, where ``F`` is the testbench's longest fill latency
(140 and 40 cycles), ``M`` is 14 and ``W`` is 4 + WL. Note that ``G`` is a
worst-case figure far above the waits seen, so the count of granted scrubs
(at least 20, the figure the tests already asked for) is the check that fails
when the hold is missing.

.. table:: Aged scrub results

   ========================  ======  =================  ==============  ============
   Test                      ``G``   Longest aged wait  Scrubs granted  Target
   ========================  ======  =================  ==============  ============
   scrub_credit_full_pool    17400   132                32              at least 20
   scrub_random              17300   161                55              at least 20
   ========================  ======  =================  ==============  ============

The testbench programs the register values listed in the following table,
which are LPDDR4X figures at 3200 MT/s rounded up to 2.5 ns cycles. WL is 4
and tZQCAL is 400.

.. table:: Testbench timing registers (cycles)

   ======  =====  ======  ======  =====  =====  ======  ========  ======  =====  ======
   tRCD    tRPpb  tRPab   tRAS    tRC    tRRD   tFAW    tRTP      tWRPRE  tCCD   tRTRS
   8       8      9       17      25     4      16      3         15      4      6
   ======  =====  ======  ======  =====  =====  ======  ========  ======  =====  ======

.. table:: Testbench timing registers, continued (cycles)

   ======  =====  ======  ======  =====  =====  ======  ========  ======  ======  ======
   tRTW    tWTR   tWTRR   tMRW    tMRD   tMRR   tRFCpb  tPBR2PBR  tRFCab  tZQLAT  DERATE
   10      12     8       4       6      2      36      36        72      12      1
   ======  =====  ======  ======  =====  =====  ======  ========  ======  ======  ======

The results are listed in the following table, measured by ``make test``
(``dv/unit/sched/test_sched.py``). The column share is the unit alone, with no
refresh, against the block's figure for the same traffic. The ``B`` of the
wait rows is the bench's smaller figure (section "Urgency and starvation
bound"), with one PRE and one ACT per entry, which is below the bound of the
terms table.

.. table:: Unit results

   ========================================  ==================  ====================
   Figure                                    Target              Measured
   ========================================  ==================  ====================
   column spacing on page hits, RD and WR    4 cycles (tCCD)     4 cycles in every
                                                                 one of 4 x 149 gaps
   column share, two writes to one read      80% (block)         81.9%
   of sequential lines, seed 21
   the same, seeds 1, 2 and 3                80% (block)         88.7%, 85.2%,
                                                                 86.7%
   longest wait, random traffic,             within ``B``        658 cycles,
   SCHED_STARVE = 0x400                                          ``B`` = 17,248
   longest wait, random traffic,             within ``B``        358 cycles,
   SCHED_STARVE = 96                                             ``B`` = 16,320
   longest wait, SCHED_STARVE = 64           within ``B``        231 cycles,
                                                                 ``B`` = 16,288
   longest delay from URGENT to REFPB,       within the bound    32 cycles in 151
   3200 MT/s register set                    (104 cycles)        waits
   the same, slow register set               within the bound    68 cycles in 132
                                             (193 cycles)        waits
   ========================================  ==================  ====================

The delays of ``urgent_refresh_bound`` are counted only over waits with at
most one MRR, one ZQSTART and one ZQLATCH of the rank, as the bound requires.
The testbench stands in for the refresh engine and refreshes one bank at a
time, so the case covers neither the all-bank fallback nor refresh of the
other rank.

With one earlier traffic pattern the case ``register_copy`` issued a ZQSTART
728 cycles before the reload that raises tZQCAL from 400 to 800. The timing
engine then kept ``tim_zql_ready`` set by the old value, while
``a_zql_ready_exact`` applied the new one. The case passes with the current
traffic, and the timing engine has not been changed, so the weakness stays
listed in the README.
