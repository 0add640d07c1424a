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
   pdm_sched_pick      masks, candidates, direction, classes, oldest pick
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
  direction.
* An ACT candidate needs the bank closed, ``tim_act_ready``, the bank outside
  ``ref_block``, the rank's ``ref_urgent`` bit low and the entry's row
  direction equal to the bus direction.
* A PRE candidate needs the bank open on another row, ``tim_pre_ready``, no
  queued entry of the bus direction hitting the open row (unless the entry is
  the oldest urgent entry) and the entry's row direction equal to the bus
  direction.

An RMW or a scrub waiting for its merge counts as a write for ACT and PRE.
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
   1      PRE of a bank in ``ref_block``, lowest bank first
   2      urgent entries, any command
   3      high-QoS entries (QoS at least HIGH_QOS), column commands
   4      high-QoS entries, ACT and PRE
   5      other entries, column commands
   6      other entries, ACT and PRE
   =====  ==================================================================

The pick is registered with its entry, kind, port, slot and merge line. An
entry changes state only in a cycle in which ``dfi_sched_accept`` is high.
``sched_cmd_valid`` is low while ``fsw_traffic_en`` is low. An ACT to a bank
that has entered ``ref_block`` or to a rank whose ``ref_urgent`` bit has risen
since it was picked is withdrawn, and so is a RD or WR to a bank in
``ref_block`` of such a rank.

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

The page policy is open page. A row is closed only when no queued entry of
the bus direction hits it, when the oldest urgent entry needs another row of
the bank, or when the bank is in ``ref_block``. A row left open by the other
direction is closed by a miss of the current one even while entries of the
other direction still hit it, and those entries open it again after the
next turn. ACT and PRE are offered only for entries of the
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
the bus direction follows the head.

An entry issues its final command within ``B`` cycles of admission, not
counting cycles with ``fsw_traffic_en`` low nor the two cycles after each rise
of ``fsw_traffic_en``. A command is issued only when the enable was high in
both cycles of the pick loop and is high in the cycle it is presented, so an
enable that toggles every cycle lets no command issue at all. The terms of
the bound are listed in the following table.

.. table:: Terms of the starvation bound

   ===========  ===============================================================
   Term         Value
   ===========  ===============================================================
   ``S``        SCHED_STARVE
   ``N``        32, the queue depth
   ``L``        4, the cycles from a command's accept to the next dependent one
   ``D``        DERATE, or 0 when derating is never active
   ``M``        cycles from an RMW's or scrub's RD accept to its
                ``dfi_merge_valid``
   ``F``        cycles from a fill's RD accept to its ``ecc_fill_done_valid``
   ``Q``        cycles from a write-back's admission to its
                ``ecc_copy_done_valid``
   ``T_pre``    max(tRAS + D, tRTP, tWRPRE)
   ``T_act``    max(tRPpb + D, tRPab + D, tRC + D, tRRD + D, tFAW, tRFCpb)
   ``T_col``    max(tRCD + D, tCCD, tRTRS, tRTW, tWTR, tWTRR)
   ``T_ref``    tRPpb + D + tPBR2PBR + tRFCpb + tRFCab
   ``R``        the urgent refresh delay bound of the interface specification
                (Refresh section), with its ``N`` term
   ``K``        POSTPONE - URGENT + 1, plus one for each per-bank refresh
                interval that ends within ``K R``
   ``U``        K R
   ``E``        tRRD + D + L, the delay one refresh command in the slot adds
                to a step
   ``I``        0.25 TREFI, the shortest per-bank refresh interval
   ``J``        POSTPONE + 17, the refresh a rank can issue ahead of its
                elapsed intervals in any window
   ``Z(T)``     4 (T / I + J), the refresh commands of the channel within
                ``T`` cycles
   ``P``        16 + N, the ECC victim copies that start within one head time
   ``H_0``      4 (2 T_pre + 2 T_act + 2 T_col + 6 L) + max(M, F) + Q + T_ref
                + U
   ``H``        (H_0 + 4 E J + 2 (N - 1) E + P (4 + L)) / (1 - 4 E / I),
                rounded up
   ``B``        S + N H
   ===========  ===============================================================

``H`` is the solution of ``H = H_0 + E Z(H) + 2 (N - 1) E + P (4 + L)``,
because the refresh commands that fall within one head time depend on the
head time itself. It is finite only when ``4 E`` is shorter than ``I``.
At the 3200 MT/s figures of the unit bench (tRRD 4, DERATE 1) ``E`` is 9,
and the device's per-bank interval of 488 ns gives ``I`` 48 at 400 MHz,
above the 36 needed. At the slower set points the interval spans fewer
controller cycles while the loop ``L`` stays at four, so the condition fails
there (at 1600 MT/s, with tRRD 2 and DERATE 1, ``E`` is 7 and ``I`` is 24),
and the bound gives no figure for them. The argument charges every refresh
command of the channel a full ``E`` against the head, which no tighter
figure replaces yet.

The bound follows from these steps.

#. An entry ``E`` is urgent ``S`` counted cycles after admission. Every older
   entry was admitted earlier and counts in the same cycles, so it is urgent
   no later than ``E``.
#. Blockers are older than the entry they block. The oldest urgent entry
   therefore has no blocker, and at most ``N - 1`` entries precede ``E`` in
   the urgent order.
#. From its third cycle as head, no other entry has a command accepted to the
   head's bank, and every accepted column command has the head's direction. The
   head's candidate wins stage 2 whenever it is formed, except against a
   refresh PRE and against a row command of an older urgent entry that waits
   for its merge report or its beats. An entry needs at most a PRE, an ACT and
   a column command, and an RMW a second column command after its merge wait
   ``M``. While an RMW waits for its merge report it is not the head, so a
   younger urgent entry of its bank can close its row, and the RMW then needs a
   second PRE and ACT before its WR. That gives at most six steps, two of each
   command. Each step waits at most its spacing ``T_x`` and ``L`` cycles of
   loop. When its candidate is formed it can still be masked by the at most
   three commands already in the loop, each of which moves the step by at
   most ``T_x``, so a step ends within ``4 (T_x + L)`` cycles that are not
   excused by step 6 or step 7. The six steps give the first term of
   ``H_0``. An older urgent entry that waits for its merge report or its
   beats works only on other banks, needs at most a PRE and an ACT to open
   its row, and each of them can delay the head by at most ``E``, which
   gives ``2 (N - 1) E`` once per head time.
#. A fill frees the lines that wait on it at its ``ecc_fill_done_valid``,
   ``F`` cycles after its RD, so its time as head ends within ``F`` of its
   last command. A write-back can issue only after its copy, within ``Q`` of
   its admission.
#. Refresh can hold the head's bank once per round, because the refresh
   engine visits each bank once per round. While the rank's debt is above
   URGENT two banks are held, and the head's bank can be the second one,
   refreshed tPBR2PBR after the first. Both waits and a fallback REFAB give
   ``T_ref``. While the rank's debt is at or above URGENT, no ACT is issued
   to the rank. Each wait for the rank's next refresh command ends within
   ``R``, and each command lowers the debt by one, so the debt is below
   URGENT after at most ``K`` commands and the hold ends within ``U``. ``K``
   is finite only when ``R`` is shorter than the per-bank refresh interval,
   which holds for every set point of the specification.
#. A refresh command of the channel in the command slot (a refresh PRE of
   the scheduler, or a PRE, REFPB or REFAB of the refresh engine to either
   rank) delays the head's step by at most ``E``. It takes the slot, and a
   REFPB of another bank of the head's rank restarts the rank's ACT spacing
   (tRRD). A REFAB of the head's rank comes only while the rank is urgent,
   which step 5 counts. Each
   rank has at most one PRE and one REFPB per bank per round, and a REFAB
   counts eight refreshes and is preceded by at most eight PREs. A rank's
   refresh within ``T`` cycles is at most its elapsed intervals ``T / I`` at
   the fastest rate plus its postponed debt of at most POSTPONE and its
   pull-in of at most 16, so the channel has at most ``Z(T)`` refresh
   commands within ``T``. These cycles are counted once per head time,
   not once per step.
#. A column hold withdraws the head's command for as long as it lasts, and
   the pick then needs ``L`` cycles to present it again. A copy lasts four
   beats, and copies chain through the active and the waiting slot of the
   ECC unit. ``ecc_col_hold`` withdraws the head only when it is an ECC RD,
   and ``ecc_copy_lines`` only when its own line is being copied. A copy
   starts at a write-back admission, which needs a dirty victim, and
   victims are never pinned lines. While an ECC RD is head every accepted
   column command is a RD, so no line turns dirty except by the sector
   writes of WRs accepted before the head time, at most one for each entry.
   Each of the 16 lines is therefore copied at most once in the head time,
   plus once for each such write, which gives ``P`` copies and at most
   ``P (4 + L)`` withdrawn cycles. A head WR or fill RD is withdrawn only
   by the one copy of the victim its line replaced.
#. Each entry ahead of ``E`` is head for at most ``H`` cycles, and so is
   ``E``, which gives ``B = S + N H``.

The bound rests on the assumptions about the scheduler's inputs listed in the
following table, and on no others. A formal proof of the bound must assume
exactly these of its free inputs.

.. table:: Assumptions of the starvation bound

   ======================================  ===========================================
   Input                                   Assumption
   ======================================  ===========================================
   ``fsw_traffic_en``                      cycles with it low, and the two
                                           cycles after each rise, are not
                                           counted
   ``dfi_sched_accept``                    high for every presented command, except
                                           in a cycle whose slot a refresh command
                                           of the channel takes
   ``tim_*_ready``                         set within the spacing ``T_x`` of the last
                                           command that cleared it, and held until
                                           the next such command
   ``ref_block``                           holds a bank once per refresh round, for
                                           at most ``T_ref`` per hold
   refresh hold of an urgent rank          lifts within ``U``
   refresh commands of the channel         at most ``Z(T)`` within any ``T``
                                           cycles, each a PRE of a held bank, a
                                           REFPB of a held closed bank or a REFAB
                                           of an urgent closed rank
   ``dfi_merge_valid``                     within ``M`` of the RD
   ``ecc_fill_done_valid``                 within ``F`` of the fill's RD
   ``ecc_copy_done_valid``                 within ``Q`` of the write-back's
                                           admission
   ``ecc_col_hold``, ``ecc_copy_lines``    withdraw a presented column command for
                                           at most ``Q`` cycles at a time, and
                                           the head's command for at most ``4 P``
                                           cycles within one head time
   ======================================  ===========================================

Step 5 and step 6 assume the refresh engine behaviour of the specification's
Refresh section, ``M`` and ``F`` depend on the read latency of the PHY, and
``Q`` on the copy queue of the ECC unit. The copy count ``P`` of step 7 is
argued from the ECC unit's design and is not proven. The unit bench checks
its waits against an earlier form of the bound, with one PRE and one ACT per
entry and without ``F``, ``Q``, ``U``, tPBR2PBR and the terms of steps 6
and 7 and of older urgent entries, which is the smaller figure (Verification section). The entry bookkeeping it relies
on, that every admitted entry is held once and freed once after its final
command, is proven by ``make formal``.

Steps 1 and 2 are proven unbounded by ``make formal`` on a scheduler of four
entries (two host, two channel). Every held entry's countdown is at most
SCHED_STARVE, an entry is urgent once it has waited SCHED_STARVE counted
cycles, an older held entry's countdown never exceeds a younger one's, and
every blocker is a held entry older than the entry it blocks. The first
part of step 3 is proven the same way: the pick stage's head is the oldest
urgent entry that can issue, one cycle late, and from its third cycle as head
no other entry has a command accepted to its bank and every accepted column
command has its direction. While an entry is head, stage 1 forms no
candidate of another entry for its bank. From its third cycle the head
forms the candidate of the command it needs whenever that command's permit
is up and no command accepted in that cycle or the one before masks its
bank, its rank or the bus, and a head candidate that survives stage 2 wins it except
against a refresh PRE or a row command of an older urgent entry. No entry
is head two cycles after its final command, which is the head-time part of
step 4.

The harness states the time of each step of step 3 as a count of counted
cycles that are not excused, taken from the cycle the entry becomes head or
issues a command, and restarted while refresh holds its bank or rank. A
refresh command in the slot excuses ``E`` cycles (``T_x + L`` at the
harness figures), and a column hold that withdraws the head's command
excuses its own cycles and ``L`` after. The count must stay within
``4 (T_x + L)``, 24 at the harness figures. No engine closed this step
property unbounded, so it is left out of ``make formal``, and only a
bounded run from reset, which passes 39 steps, was made (Verification
section). Steps 5 to 8, and so the bound itself, are argued only. The harness also asserts ``B`` at its
own figures (every ``T_x`` 2, ``M``, ``F`` and ``Q`` 2, ``T_ref`` and ``U``
4 and SCHED_STARVE at most 3), but that assertion still uses ``H_0`` with
the withdrawals of step 3 in place of steps 6 and 7, the harness does not
bound how often column holds recur, and no engine closed it within the
time-out, so it is left out of ``make formal``. The harness counts only
cycles with the enable high in that cycle and the two before it.

The harness sets every timing permit exactly when its spacing from the last
command that cleared it ends, as the timing engine does, which is narrower
than the assumption in the table above. With permits that may rise early
for one bank and late for another, a stream of commands to other banks
could keep the head's permit low, so the looser form is not known to be
enough.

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
``tim_zql_ready`` adds tZQCAL. ``tim_bank_open`` and ``tim_bank_row`` cover
the commands accepted up to ``c-1``.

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
``a_no_hit_held_urgent``).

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
