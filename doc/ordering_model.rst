====================================
Porphyry-DMC Channel Ordering Models
====================================

.. sectnum::

Design
======

The ordering protocol of a channel is model-checked in Murphi with three
models in ``dv/murphi``. The message model (``chan_msg.m``) holds the queue
entries, a one-line ECC line cache and the messages that pass between them,
and checks data, order, ownership and progress over every interleaving. The
two-line cache model (``chan_cross.m``) is a smaller message model with two
cache lines and three ECC lines, in which two misses can wait on fills in
each other's banks. The pipeline model (``chan_pipe.m``) follows the
scheduler cycle by cycle from the arbiter grant through admission, the
two-stage pick and the accept, and checks that the hazard vectors stay exact
while entries are freed and reused. A second setting of it replaces the
data-line writes with fills and write-backs of ECC lines.

The models are built with rumur (two threads) and run by
``dv/murphi/run.sh``, which is called by ``make model`` outside CI. The
script takes a build folder (default ``/tmp/pdm_murphi``) and fails on a
model error, a missing ``No error found`` line, a cover that is never
reached, or a run longer than five minutes. It also builds copies of the
models in the build folder with one or more rules switched off by their
constants, and each of those must stop on its named error.

The rules in section 6 were needed to make the models pass. They bind the
RTL. Each counterexample in section 7 is written as a directed test.

Message model
=============

Contents
--------

The model is sized so that every kind of request can meet another on one
line and on one ECC line. Its contents are listed in the following table.

.. table:: Message model contents

   ========================  ===================================================
   Element                   Size in the model
   ========================  ===================================================
   queue entries             4, of which 2 are kept for fills and write-backs
   data lines                D0 and D1 in ECC line E (bank 0), D2 in ECC line F
                             (bank 4)
   ECC line cache            1 line, per-sector valid, dirty bit, pin count
   data values               two bytes per line, two distinct write values
   merge lines               1
   read tracking FIFO        2 records
   host requests             read of D0, D1 or D2, full write or one-byte
                             partial write of D0 or D1
   entry kinds               READ, WRITE, RMW, ECC fill, ECC write-back
   ========================  ===================================================

The ECC bytes of a data line are modelled as a copy of its data, so a check
byte matches exactly when it equals the data it covers. An ECC line is the
pair of sectors of its two data lines. D2 is only read, so F is never dirty.
The scheduler may issue any entry whose blocker vector is empty, in any
order, subject to the urgency rules. Every entry can turn urgent, oldest
first.

A request is admitted in one step. The step evicts an unpinned victim line
(a dirty victim becomes a write-back entry carrying its valid sectors),
allocates the fill when a read or RMW needs a sector that is not valid and no
fill of the line is in flight, and then allocates the host entry. The three
entries are allocated oldest first in that order. The messages are the RD
data returned in command order (to a port, to a merge line or to the cache),
the merge completion, and the write-done of each WR in WR order. A message
that reaches an entry or a cache line that does not expect it is an error.

Checks
------

The properties checked on every reachable state are listed in the following
table.

.. table:: Message model properties

   ==============================================  ================================
   Property                                        Form
   ==============================================  ================================
   a read returns the last write ordered before    assertion at read return
   it (admission order)
   an RMW merges onto the last ordered write       assertion at merge
   read data matches its captured ECC bytes        assertion at read and merge
   ECC bytes (cache, then youngest pending         invariant
   write-back, then DRAM) match the data as the
   DRAM holds it
   a drained queue leaves DRAM equal to the        invariant (WAW)
   reference memory
   RD and WR issue only with the ECC sector or     assertion at issue
   line present
   pin count equals the entries using the line,    invariants
   and no line an entry still needs is evicted
   at most one fill per line, and a fill in        invariants
   flight belongs to the cached line
   every blocker bit names a valid older entry     invariant
   that has not issued its final command
   host entries stay out of the reserved entries   invariant
   from every state the queue can drain            liveness
   no state without an enabled rule                deadlock detection
   ==============================================  ================================

Left out
--------

The model leaves out scrub entries, uncorrectable errors and poison, DRAM
timing, direction watermarks and QoS. It has one cache line, so the
crossed-fill deadlock (two misses whose fills sit in each other's banks) can
not be built in it. That case is the subject of section 3.

Two-line cache model
====================

Contents
--------

The model is the smallest in which the crossed-fill deadlock can be built.
Read R1 of A (bank 0) and read R2 of B (bank 4) miss, and their fills F1 of
EA (bank 4) and F2 of EB (bank 0) must be older than the reads and be their
blockers. Its contents are listed in the following table.

.. table:: Two-line cache model contents

   ========================  ===================================================
   Element                   Size in the model
   ========================  ===================================================
   queue entries             4, of which 2 are kept for fills and write-backs
   data lines                A and C in bank 0, B in bank 4, each the only
                             sector of its own ECC line
   ECC lines                 EA and EC in bank 4, EB in bank 0
   ECC line cache            2 lines, valid and dirty bits, pin count
   data values               one byte per line, two distinct write values
   read tracking FIFO        2 records
   host requests             read of A, B or C, full write of A
   entry kinds               READ, WRITE, ECC fill, ECC write-back
   ========================  ===================================================

Admission follows the message model. A miss may take an empty cache line or
any unpinned one, chosen freely, and a dirty victim becomes a write-back
entry older than everything else of the admission. Urgency, the bank and
direction hold and the issue rule are those of the message model. The
properties are those of the message model less the merge checks, and the
covers include both cache lines pinned, two reads each waiting on a fill in
the other bank, and a fill blocked behind the write-back of its line (the
dirty line was evicted and a later request missed on it again).

Rule switches
-------------

The constants in the following table select the rules. The values in the
second column are those of the RTL, and ``run.sh`` builds the variants in
the third column, which must deadlock.

.. table:: Two-line cache model switches

   =============  =======  ==============  ======================================
   Constant       RTL      Variant         Meaning
   =============  =======  ==============  ======================================
   FILL_FIRST     true     false           the fill is allocated in the
                                           admission of its line, ahead of it
                                           (false: in a later step once an
                                           entry is free)
   BLOCKED_HOLDS  false    true            a blocked urgent entry holds its bank
                                           and the bus direction
   HOST_WRITES    true     false           host writes of A are offered
   =============  =======  ==============  ======================================

The following choices were made for the model. An entry whose fill is still
to be allocated counts as blocked. A write admitted while its line waits for
a fill is not blocked by the fill, because a full write needs no ECC bytes
from DRAM. With FILL_FIRST false a fill is younger than the reads it blocks,
so the check that every blocker is older is relaxed for fills in that
setting only.

Left out
--------

The model leaves out RMW, merge lines, partial write-backs and the sectors
of an ECC line, which the message model covers. It also leaves out scrub
entries, DRAM timing, direction watermarks and QoS.

Pipeline model
==============

Contents
--------

The pipeline model has three entries, two data lines and read and write
entries. One rule is one clock cycle. Its inputs in every cycle are the arbiter grant
(none, or a read or write of either line), a higher-priority command
announced for the next cycle, and the stage 2 choice. The stages are listed
in the following table, for a line granted in cycle ``g`` on an idle channel.

.. table:: Pipeline stages

   =====  ==================================================================
   Cycle  Stage
   =====  ==================================================================
   g      arbiter grant, allowed while the registered ``sched_ready`` is high
   g+1    admission stage 1: compare with every valid entry that has not
          issued its final command and with the line in stage 2, take the
          lowest free index, remove this cycle's clears
   g+2    admission stage 2: remove this cycle's clears, store the vector
   g+3    pick stage 1: candidates from the registered entries
   g+4    pick stage 2: one candidate chosen, registered
   g+5    command accepted, blocker bit cleared, a read entry freed
   =====  ==================================================================

A write entry is freed four cycles after its WR accept (``dfi_wr_done``).
Stage 2 picks nothing in a cycle in which a command was accepted or in the
cycle after, because stage 1 could not see it. An announced command holds
stage 2 back and masks the two following cycles in the same way. No write is
granted in the three cycles after a write grant. Stage 2 may choose any
candidate, which stands for every ready-first policy, but urgent candidates
go oldest first. The model constants are listed in the following table.

.. table:: Pipeline model constants

   ===========  =====  ====================================================
   Constant     Value  Meaning
   ===========  =====  ====================================================
   ENTRIES      3      scheduler entries
   WR_DONE      3      cycles a write entry stays after its WR accept, less 1
   STARVE       4      cycles after which an entry is urgent
   GAP          8      smallest spacing of announced commands
   BOUND        19     STARVE + 3 x ENTRIES + 6, the checked issue bound
   FILL_LAT     3      cycles from a fill accept to its data in the cache,
                       less 1
   FILL_KEEP    true   a fill entry stays allocated until its data is in
                       the cache (false: freed at its RD accept)
   ECC_TRAFFIC  false  fills and write-backs of ECC lines in place of the
                       data-line writes and announced commands
   ===========  =====  ====================================================

ECC traffic
-----------

With ECC_TRAFFIC set, data lines 0 and 1 have the ECC lines 2 and 3, which
start invalid. The arbiter may grant a read of a data line whose ECC line is
valid or filling, a fill of an ECC line that is neither, or a write-back of
a valid ECC line that no read in the table or the admission stages uses.
The write-back invalidates the line at its grant and is an ordinary write of
the ECC line address, and the fill is an ordinary read of it, so a fill
granted after a write-back of its line is ordered behind it by the hazard
compare. A read admitted while a fill of its ECC line is allocated records
the fill as a blocker, also after the fill's RD accept. The fill leaves the
hazard compare at its RD accept, and its data is written into the cache
FILL_LAT + 1 cycles later. In that cycle the ECC line turns valid, the
fill's blocker bit clears, and the fill entry is freed.

The following choices were made for the model. The fill of a miss is
granted in its own cycle ahead of the read, where the RTL admits both in
one admission. A fill accept clears no blocker bit. FILL_LAT is shorter than
the read latency of any set point, which only shortens the window in which
an index can be reused. With FILL_KEEP false a blocker bit may name a freed
fill index, and the blocker invariants allow that in that setting only, so
that the reuse itself is reached.

Checks
------

The properties of the pipeline model are listed in the following table.

.. table:: Pipeline model properties

   ==============================================  ================================
   Property                                        Form
   ==============================================  ================================
   every stored blocker bit names a live, older,   invariant
   same-line entry where either is a write
   every blocker bit in stage 2 names a live       invariant
   entry
   admission takes only a free index               invariant and assertion
   a command names a valid entry that has not      assertion at accept
   issued and has no blocker
   no same-line pair where either is a write       assertion at accept
   issues out of admission order
   an admitted line always finds a free entry      assertion at admission
   every entry issues within BOUND cycles of       assertion on one tracked entry
   entering the table
   a read issues only with its ECC line valid      assertion at accept
   a fill in flight keeps its entry until its      invariant
   data is in the cache
   ==============================================  ================================

The bound is checked on one entry at a time, chosen freely when it is
stored, so every entry is covered while the state stays small.

Left out
--------

The pipeline model leaves out RMW, scrub entries, ACT and PRE, the timing
ready vectors and the bus direction. Column commands are spaced only by the
accept masks. Refresh and sequencer commands are modelled as announced
commands that mask every candidate. The ECC traffic setting leaves out the
data-line writes and the announced commands, because the state space of the
model with both passes five minutes, and it leaves out the cache update of
a WR.

Results
=======

The results of ``make model`` are listed in the following table. The runs
used two threads, and a variant stops on its first error, so its state count
varies from run to run.

.. table:: Model results (make model)

   ===========================  =====================  ========  ==========  =====  ===============
   Setting                      Changes                States    Rules       Time   Result
   ===========================  =====================  ========  ==========  =====  ===============
   chan_msg                     none                   207,970   668,147     35 s   No error found
   chan_cross                   none                   66,103    215,898     13 s   No error found
   chan_pipe                    none                   526,646   1,050,828   31 s   No error found
   chan_pipe_ecc                ECC_TRAFFIC            92,455    169,113     7 s    No error found
   cross_late_fill_holds        FILL_FIRST off,        744       1,133       0 s    deadlock (MT-7)
                                BLOCKED_HOLDS on
   cross_late_fill_holds_reads  as above, HOST_WRITES  3,002     6,566       0 s    deadlock (MT-8)
                                off
   pipe_fill_freed_at_rd        ECC_TRAFFIC,           23,382    30,261      1 s    read issued
                                FILL_KEEP off                                       without its ECC
                                                                                    sector (OT-8)
   ===========================  =====================  ========  ==========  =====  ===============

Every cover of the models is reached. The covers include a partly valid
write-back, a fill in flight over a sector that a later WR has made valid, a
fill blocked behind a write-back of its line, an urgent entry holding its
bank, a full queue, both cache lines pinned, two reads each waiting on a
fill in the other bank, a read waiting on a fill whose RD has issued, a
blocker bit cleared in the cycle it is stored, and a same-line write
admitted behind a line in stage 2. The covers of the pipeline model that
belong to one setting of ECC_TRAFFIC are taken as reached in the other.

Ordering rules
==============

The following rules were needed for the models to pass. They bind the RTL.
The last column names the counterexample of section 7 that breaks when the
rule is removed.

.. table:: Ordering rules

   =====  ==========================================================  =======
   Rule   Statement                                                   Test
   =====  ==========================================================  =======
   OR-1   The hazard compare covers every valid entry that has not    OT-4,
          issued its final command and the line in admission stage    OT-3
          2. An entry whose final command has been accepted is left
          out.
   OR-2   The clears of the compare cycle and of the store cycle are  OT-1,
          removed from the vector before it is stored.                OT-2
   OR-3   Stage 2 of the pick masks every column candidate for the    OT-5
          commands accepted in the current and the previous cycle.
   OR-4   ``sched_ready`` is computed from the free entries less the  OT-6
          lines in both admission stages.
   OR-5   Urgent candidates are picked oldest first.                  OT-7
   OR-6   A fill writes only the cache sectors that are still         MT-1
          invalid when its data arrives.
   OR-7   The hazard compare orders a fill of an ECC line behind an   MT-2
          older write-back of that line.
   OR-8   A partial write-back merges with the cache's valid sectors  MT-3
          on top of the DRAM bytes.
   OR-9   A line is evicted only at pin count zero. The pin is taken  MT-4
          at admission and released at the user's final command (RD
          of a read, WR of a write or RMW).
   OR-10  An entry admitted while a fill of its ECC line is in        MT-5
          flight records the fill as a blocker, whatever its own
          sector state.
   OR-11  A fill entry stays allocated until its data has been        MT-6,
          written into the cache. Its blocker bit clears then, and    OT-8
          its index is not reused before. It leaves the hazard
          compare at its RD accept.
   OR-12  Victim write-back, fill and line are allocated in one       MT-7,
          admission, in that age order, and the line waits until      MT-8
          every entry and merge line it needs is free.
   OR-13  An urgent entry holds its bank and the bus direction only   MT-7,
          while it can issue. Among urgent entries the older one      MT-8
          wins.
   OR-14  A merge line is released when the write data of the entry   none
          that holds it has left the data RAM.
   OR-15  No RD is issued into a full read tracking FIFO. The RTL     none
          has no back-pressure and keeps this rule through the PHY
          read latency limit of the interface specification.
   =====  ==========================================================  =======

Admission stage 1 may also take an index freed in the same cycle. A copy of
the pipeline model with that bypass passes, so the RTL may use it or not.

Counterexamples as tests
========================

Each counterexample below was found by running a copy of the model with the
named rule removed. The models as committed hold every rule. Cycle numbers
are those of section 4.1 on an idle channel. The RTL pipeline may be deeper,
so every directed test sweeps the offset of the second request over at least
0 to 8 cycles, which places one run on the cycle given.

Pipeline tests
--------------

**OT-1** (OR-2, compare cycle). Stimulus: RD of line B granted in cycle 0, RD
of line A in cycle 1, WR of line B in cycle 4. The first RD is accepted in
cycle 5, which is the cycle of the write's admission compare. Expected: the
write does not keep a blocker bit for the freed index, issues after the RD,
and a later read of B returns the write's data. The scheduler assertion that
every blocker bit names a valid entry that has not issued holds.

**OT-2** (OR-2, store cycle). Stimulus: RD of line B in cycle 0 and again in
cycle 1, WR of line B in cycle 3. The first RD is accepted in cycle 5, the
cycle in which the write's vector is stored. Expected as for OT-1.

**OT-3** (OR-1, line in stage 2). Stimulus: WR of line A (W1) in cycle 0, RD
of A (R) in cycle 4, WR of A (W2) in cycle 5. W2 is compared while R is in
stage 2. Expected: R is accepted before W2 and returns W1's data. On the PHY
the column commands to A come in the order W1, R, W2.

**OT-4** (OR-1, final command issued). Stimulus: WR of line A in cycle 0, RD
of A in cycle 1, and a further RD of A granted in each cycle from the WR
accept (cycle 6) until its ``dfi_wr_done``. Expected: every read issues and
returns the write's data, and no read waits on the write after its WR.

**OT-5** (OR-3). Stimulus: RD of line B in cycle 0 and WR of line A in cycle
1, with nothing else queued. The RD is accepted in cycle 5. Expected: exactly
one RD to B reaches the PHY and four read beats return for it. Without the
mask a second RD of the freed entry is accepted in cycle 7.

**OT-6** (OR-4). Stimulus: grant a read in every cycle that ``sched_ready_rd``
allows until the queue is full, then keep granting as it drains. Expected:
every granted line is admitted into a free entry and returns its data once.

**OT-7** (OR-5). Stimulus: set SCHED_STARVE low, keep several reads of other
lines ready in every cycle and queue three entries that turn urgent together.
Expected: each entry issues within the starvation bound of the scheduler
specification. Without the oldest-first rule an urgent entry waits past it.

**OT-8** (OR-11). The test needs inline ECC. X0 is a data line of ECC line E
and Y0 a data line of another ECC line G, and neither ECC line is cached.
Stimulus: read X0, so that the fill F of E is admitted with it. Then read Y0
so that the fill of G is admitted in the cycle after the RD of F is
accepted, sweeping the offset over 0 to 16 cycles around that cycle. In the
model trace the fill of G is granted in the cycle of the RD accept of F and
the read of Y0 three cycles later. Expected: X0 and Y0 return correct data
with OKAY and no ECC error is logged. On the PHY the RD of Y0 follows the
last beat of the fill RD of G. Without the rule the fill of G takes the
index of F, the data of F clears that bit, and the read of Y0 issues before
G's data is in the cache.

Message tests
-------------

The message tests need inline ECC. X0 and X1 are two data lines of one ECC
line E and X2 is a line of another ECC line. Eviction of E is forced with
reads of enough other ECC lines to replace it in the ECC line cache.

**MT-1** (OR-6). Stimulus: E not cached. Full write of X1, then a read of X0
on the next cycle, so the fill of E is in flight when the WR of X1 issues.
Expected: X0 returns its old data with OKAY, and a later read of X1 returns
the new data with no corrected or uncorrectable error logged.

**MT-2** (OR-7). Stimulus: full write of X0 and wait for its WR. Evict E,
which queues a write-back, then read X0 at once. Expected: X0 returns the
written data with no ECC error. The fill RD of E follows the write-back WR of
E on the PHY.

**MT-3** (OR-8). Stimulus: full write of X1 with E not cached, wait for its
WR, then evict E while its X0 sector is still invalid, then read X1. Expected:
X1 returns the written data with no ECC error.

**MT-4** (OR-9). Stimulus: read X0 on a miss, and while it is queued read
lines of other ECC lines until E would be the victim. Expected: E stays
cached until the read of X0 has issued, and X0 returns correct data.

**MT-5** (OR-10). Stimulus: two reads of X2 in consecutive cycles with its
ECC line not cached. Expected: both return correct data with OKAY and no ECC
error.

**MT-6** (OR-11). Stimulus: read X0 on a miss, then reads of other lines in
every cycle so that entries are freed and reused while the fill is in
flight. Expected: X0 returns correct data with OKAY, and the fill's entry is
not reused before its data is in the cache.

The next two tests use A in bank 0 with its ECC line in bank 4 and B in bank
4 with its ECC line in bank 0, neither ECC line cached, and SCHED_STARVE at
its smallest value so that the entries turn urgent before their fills have
issued. Each was found with both OR-12 and OR-13 removed. A copy with only
one of the two removed passes (section 8).

**MT-7** (OR-12, OR-13). Stimulus: read B, and a full write of A in the next
cycle, with no other traffic. Expected: the fill RD of B's ECC line, the RD
of B and the WR of A all reach the PHY, B returns correct data with OKAY,
and the watchdog stays quiet. In the counterexample the fill is allocated
after both host entries. The blocked urgent read of B holds the read
direction against the write of A, the write holds bank 0, and the fill in
bank 0 waits behind it.

**MT-8** (OR-12, OR-13). Stimulus: read A and read B in consecutive cycles,
with no other traffic. Expected: both fill RDs reach the PHY ahead of the
RDs of A and B, and both reads return correct data with OKAY within the
starvation bound. In the counterexample both fills are allocated after both
reads. The urgent read of A holds bank 0 against the fill of B's ECC line,
and the urgent read of B holds bank 4 against the fill of A's ECC line.

Limits
======

At the sizes used, some rules are not shown to be needed. A copy of the
message model without the reserved entries passes, and so does a copy in
which blocked urgent entries hold their bank, even with the fill allocated
after its line. In the two-line cache model the deadlock needs both OR-12
and OR-13 removed. A copy with FILL_FIRST false alone passes (151,831
states) and so does a copy with BLOCKED_HOLDS true alone (66,103 states).
Both were run by hand and are not part of ``make model``. With the fill
older than its line the oldest entry is never blocked, and with blocked
entries holding nothing a fill is never held back by the reads that wait on
it. Both rules stay in the RTL, because the model shows only that one of
them is enough at this size.

The bound of the pipeline model holds for three entries and read and write
entries only. It is a check of the pick and mask structure, not of the
starvation bound of the full scheduler. At the RTL, ``make formal`` proves
the urgency order, the blocker order and the head's hold on its bank, and
the bound itself is argued in the scheduler description.
