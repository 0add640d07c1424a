=====================================
Porphyry-DMC Interface Specification
=====================================

.. sectnum::

Design
======

Porphyry-DMC is a dual-channel LPDDR4X memory controller. Four AXI4 host ports
and one APB register port are served on one clock, ``clk``. Each of the two
channels (channel 0 and channel 1) drives an x16 device of two ranks with eight
banks each through a DFI-style command-level PHY interface at a 1:4 ratio. The
PHY owns the DRAM clock, which runs at four times ``clk``, so every ``clk``
cycle carries one command slot and 128 bits of data per channel.

Every host request is cut into 64-byte lines. A line lives in exactly one
channel and is moved by one BL32 read or write, which occupies the channel's
data bus for four cycles. Peak bandwidth is one line per channel every four
cycles, 32 bytes per cycle in all (12.8 GB/s at 400 MHz).

Commands and mode-register fields cross the PHY interface by name. The PHY
packs them into CA bits, so no JEDEC command or mode-register encoding appears
in the controller.

Clock and reset
===============

There is one clock domain. ``rst_n`` is asserted asynchronously and released
through a synchronizer inside the block, two ``clk`` edges after the pin rises.
Every control flop is reset. The DRAM reset output ``phyN_reset_n`` stays low
until the initialization sequence releases it.

Top-level ports
===============

The ports of ``pdm_top`` are listed in the following tables. ``N`` is the
channel (0 or 1) and ``P`` the host port (0 to 3). The parameter
``AXI_ID_WIDTH`` (default 6) sets the width of every AXI ID.

.. table:: Clock, reset and interrupt

   ============  =====  =====  ==============================================
   Port          Dir    Width  Meaning
   ============  =====  =====  ==============================================
   clk           in     1      controller clock
   rst_n         in     1      asynchronous active-low reset
   irq           out    1      level interrupt, OR of enabled IRQ_STATUS bits
   ============  =====  =====  ==============================================

Each host port is a complete AXI4 slave. Its signals carry the prefix
``sP_axi_`` and follow the AXI4 names.

.. table:: AXI4 host port P

   ==================================================  =====  ==================
   Port                                                Dir    Width
   ==================================================  =====  ==================
   sP_axi_awid, sP_axi_arid                            in     AXI_ID_WIDTH
   sP_axi_awaddr, sP_axi_araddr                        in     32
   sP_axi_awlen, sP_axi_arlen                          in     8
   sP_axi_awsize, sP_axi_arsize                        in     3
   sP_axi_awburst, sP_axi_arburst                      in     2
   sP_axi_awlock, sP_axi_arlock                        in     1
   sP_axi_awcache, sP_axi_arcache                      in     4
   sP_axi_awprot, sP_axi_arprot                        in     3
   sP_axi_awqos, sP_axi_arqos                          in     4
   sP_axi_awvalid, sP_axi_arvalid                      in     1
   sP_axi_awready, sP_axi_arready                      out    1
   sP_axi_wdata                                        in     128
   sP_axi_wstrb                                        in     16
   sP_axi_wlast, sP_axi_wvalid                         in     1
   sP_axi_wready                                       out    1
   sP_axi_bid                                          out    AXI_ID_WIDTH
   sP_axi_bresp                                        out    2
   sP_axi_bvalid                                       out    1
   sP_axi_bready                                       in     1
   sP_axi_rid                                          out    AXI_ID_WIDTH
   sP_axi_rdata                                        out    128
   sP_axi_rresp                                        out    2
   sP_axi_rlast, sP_axi_rvalid                         out    1
   sP_axi_rready                                       in     1
   ==================================================  =====  ==================

The register port is APB4 with a 12-bit byte address.

.. table:: APB register port

   ============  =====  =====  ==============================================
   Port          Dir    Width  Meaning
   ============  =====  =====  ==============================================
   apb_psel      in     1      select
   apb_penable   in     1      access phase
   apb_pwrite    in     1      write
   apb_paddr     in     12     byte address, bits 1:0 ignored
   apb_pwdata    in     32     write data
   apb_pstrb     in     4      byte strobes of a write
   apb_pprot     in     3      ignored
   apb_prdata    out    32     read data
   apb_pready    out    1      always 1, no wait states
   apb_pslverr   out    1      error on an unmapped address
   ============  =====  =====  ==============================================

Read data is sampled in the setup phase and driven in the access phase, so
a register that shows the state of another unit (STATUS, IRQ_STATUS, the
scrub positions) reads as it was one cycle before the access phase.

Each channel has its own PHY interface with the prefix ``phyN_``. The
frequency handshake is shared by both channels.

.. table:: PHY interface of channel N

   ====================  =====  =====  =========================================
   Port                  Dir    Width  Meaning
   ====================  =====  =====  =========================================
   phyN_cmd_valid        out    1      a command is issued in this cycle
   phyN_cmd              out    4      command name (section 4.1)
   phyN_cmd_rank         out    1      rank
   phyN_cmd_bank         out    3      bank
   phyN_cmd_row          out    16     row of ACT
   phyN_cmd_col          out    5      line within the row of RD and WR
   phyN_cmd_mrf          out    4      mode-register field name of MRW and MRR
   phyN_cmd_mrv          out    8      field value of MRW
   phyN_wr_valid         out    1      write data beat
   phyN_wr_data          out    128    write data
   phyN_rd_valid         in     1      read data beat
   phyN_rd_data          in     128    read data
   phyN_mrr_valid        in     1      MRR response
   phyN_mrr_value        in     8      field value in the project encoding
   phyN_ca_valid         out    1      raw CA training pattern
   phyN_ca_rank          out    1      rank of the pattern
   phyN_ca_pattern       out    6      CA pattern
   phyN_ca_vref          out    7      VREF(CA) code under test
   phyN_ca_sample_valid  in     1      sampled pattern returned
   phyN_ca_sample        in     6      sampled CA value
   phyN_ca_delay0        out    6      CA delay tap of rank 0
   phyN_ca_delay1        out    6      CA delay tap of rank 1
   phyN_reset_n          out    1      DRAM reset, active low
   phyN_cke              out    2      CKE per rank
   phyN_lane_wl_delay    out    24     write-leveling DQS delay per rank and lane
   phyN_lane_wr_delay    out    24     write DQ delay per rank and lane
   phyN_lane_rd_delay    out    24     read DQ delay per rank and lane
   phyN_lane_rd_vref     out    28     read VREF code per rank and lane
   phyN_wl_pulse         out    1      one DQS pulse on both lanes in leveling
   phyN_wl_valid         in     1      sampled levels returned
   phyN_wl_level         in     2      CK level sampled on each lane
   ====================  =====  =====  =========================================

.. table:: Shared frequency handshake

   ====================  =====  =====  =========================================
   Port                  Dir    Width  Meaning
   ====================  =====  =====  =========================================
   phy_freq_req          out    1      frequency change request
   phy_freq_sp           out    2      set point requested
   phy_freq_ack          in     1      request acknowledged
   phy_freq_ready        in     1      clock stable
   phy_freq_ready_sp     in     2      set point now being clocked
   ====================  =====  =====  =========================================

PHY interface protocol
======================

Commands
--------

A command is issued in every cycle in which ``phyN_cmd_valid`` is high. At
most one command is issued per channel per cycle. The command names are listed
in the following table with the fields each one uses.

.. table:: Command names

   =====  ==========  ================================  =======================
   Code   Name        Fields used                       Meaning
   =====  ==========  ================================  =======================
   1      ACT         rank, bank, row                   activate a row
   2      RD          rank, bank, col                   BL32 read of one line
   3      WR          rank, bank, col                   BL32 write of one line
   4      PRE         rank, bank                        precharge one bank
   5      PREA        rank                              precharge all banks
   6      REFPB       rank, bank                        per-bank refresh
   7      REFAB       rank                              all-bank refresh
   8      MRW         rank, mrf, mrv                    write a field
   9      MRR         rank, mrf                         read a field
   10     ZQSTART     rank                              start ZQ calibration
   11     ZQLATCH     rank                              latch ZQ result
   12     CBTENTER    rank                              enter CA bus training
   13     CBTEXIT     rank                              exit CA bus training
   14     MPC         rank, mrf (operation), mrv        multi-purpose command
   =====  ==========  ================================  =======================

Fields not used by a command have no meaning. ``phyN_cmd_col`` selects one of
the 32 lines of a 2 KB row, so the PHY sends it as column bits C9 to C5 with
C4 to C0 zero.

Mode-register fields
--------------------

MRW writes one named field and leaves the other bits of its mode register as
the PHY last wrote them. Fields 0 to 5 are written into, and read by MRR from,
the FSP slot selected by FSP_WR. The fields are listed in the following table. Values
marked "code" are the device's own operand values for that field, held in the
set-point registers and passed through unchanged.

.. table:: Mode-register field names

   =====  ==========  =======================================================
   Code   Name        Value
   =====  ==========  =======================================================
   0      LATENCY     read and write latency code
   1      NWR         write-recovery code
   2      ODT_DQ      DQ termination code
   3      ODT_CA      CA termination code
   4      VREF_DQ     VREF(DQ) code
   5      VREF_CA     VREF(CA) code
   6      FSP_WR      FSP slot (0 or 1) that later writes of fields 0 to 5 go to
   7      FSP_OP      FSP slot (0 or 1) that the device operates from
   8      REF_RATE    read only, by MRR (section 4.6)
   9      WR_LEV      1 enters write leveling, 0 leaves it
   10     RD_PAT_A    read calibration pattern, one bit per DRAM beat
   11     RD_PAT_B    read calibration invert mask, one bit per DQ of a lane
   12     OSC_LO      read only, by MRR: DQS oscillator count bits 7 to 0
   13     OSC_HI      read only, by MRR: DQS oscillator count bits 15 to 8
   =====  ==========  =======================================================

Fields 0 to 5 are held per FSP slot in the device. A slot holds a set point
once all six fields of that set point have been written into it for every
rank in use.

Write data
----------

For a WR issued in cycle ``n``, the four 128-bit beats of the line are driven
on ``phyN_wr_data`` with ``phyN_wr_valid`` high in cycles ``n + WL`` to
``n + WL + 3``, where ``WL`` is the write-latency field of the running set
point (section 11.2). Beat 0 holds line bytes 0 to 15. The smallest supported
``WL`` is 2. ``phyN_wr_valid`` is never high outside such a window.

Read data
---------

The PHY returns the four beats of each RD in command order on
``phyN_rd_data`` with ``phyN_rd_valid`` high. The beats of one RD may be
spaced by idle cycles. The controller never stalls read data, so the PHY may
return a beat in any cycle.

The controller keeps one record per RD from its command cycle to its last beat
in a 16-entry tracking FIFO, without back-pressure. The last beat of a RD
issued on ``phyN_cmd`` in cycle ``n`` must therefore arrive no later than cycle
``n + 63``, which is a read latency of at most 60 cycles when the four beats
are back to back, because RDs are at least four cycles apart. MRR responses
are counted separately and are not bound by this limit.

Mode-register read
------------------

Each MRR is answered by exactly one cycle of ``phyN_mrr_valid`` with the field
value in ``phyN_mrr_value``, in MRR order, in any later cycle.

MR4 refresh rate
----------------

MRR of REF_RATE returns the device's refresh-rate field decoded by the PHY
into the project encoding below. The rate multiplies the per-bank refresh
interval. Derating adds the DERATE register to tRCD, tRAS, tRPpb, tRPab, tRRD
and tRC.

.. table:: REF_RATE values

   =====  ============  ==================  =========
   Value  Name          Refresh interval    Derating
   =====  ============  ==================  =========
   0      RATE_4X       4 x tREFI           no
   1      RATE_2X       2 x tREFI           no
   2      RATE_1X       1 x tREFI           no
   3      RATE_HALF     0.5 x tREFI         no
   4      RATE_QUARTER  0.25 x tREFI        no
   5      RATE_DERATE   0.25 x tREFI        yes
   6      RATE_HOT      0.25 x tREFI        yes
   =====  ============  ==================  =========

The device's low-temperature code is returned as RATE_4X. Value 7 is treated
as RATE_HOT. The worse rank of a channel sets that channel's interval and
derating. After an MR4 response on ``phyN_mrr_valid`` in cycle ``v``, the
channel's new derating, rising or falling, is in force for every command on
the PHY command port from cycle ``v+4`` on.

Raw CA path and CA delay
------------------------

The raw CA path carries the patterns of CA training (section 8) and is idle
otherwise. A pattern is sent in every cycle in which ``phyN_ca_valid`` is
high, to rank ``phyN_ca_rank`` with VREF(CA) code ``phyN_ca_vref``, and the
PHY returns each sampled pattern on ``phyN_ca_sample`` with
``phyN_ca_sample_valid`` high, in order and after any delay.
``phyN_ca_delay0`` and ``phyN_ca_delay1`` carry the CA_DELAY fields of the
running set point for channel N (section 11.2). They are zero from reset,
take the boot set point's values when INIT_START is written, and change when
a switch, an abort or a training session loads a set point's timing. During a
session the tap of the rank under training is the one under test.

Frequency handshake
-------------------

The frequency handshake is shared by both channels and is used only by the
set-point sequencer. Its rules are given in section 7.3.

DRAM reset and CKE
------------------

``phyN_reset_n`` is low and ``phyN_cke`` is zero from reset until the
initialization sequence of section 6 drives them.

Command rules
=============

Timing
------

Every timing value is a per-set-point register counted in ``clk`` cycles
between the cycles in which two commands are issued on the PHY interface. A
command issued in cycle ``n`` followed by one issued in cycle ``m`` meets a
constraint of value ``T`` when ``m - n >= T``. The controller meets every rule
in the following table against the registers of the running set point.

.. table:: Command spacing rules

   ============  ======================================  ==================
   Register      From, to                                Scope
   ============  ======================================  ==================
   tRCD          ACT, RD or WR                           same bank
   tRPpb         PRE, ACT or REFPB or REFAB              same bank
   tRPab         PREA, ACT or REFPB or REFAB             same rank
   tRAS          ACT, PRE or PREA                        same bank
   tRC           ACT, ACT                                same bank
   tRRD          ACT or REFPB, ACT or REFPB              same rank, other bank
   tFAW          any ACT, the fifth ACT after it         same rank
   tRTP          RD, PRE or PREA                         same bank
   tWRPRE        WR, PRE or PREA                         same bank
   tCCD          RD, RD and WR, WR                       same rank
   tRTRS         RD, RD and WR, WR                       other rank
   tRTW          RD or MRR, WR                           any rank
   tWTR          WR, RD or MRR                           same rank
   tWTRR         WR, RD or MRR                           other rank
   tRFCpb        REFPB, ACT or REFPB or REFAB            same bank
   tPBR2PBR      REFPB, REFPB                            same rank, other bank
   tRFCab        REFAB, any command                      same rank
   tMRW          MRW, MRW                                same rank
   tMRD          MRW, any command other than MRW         same rank
   tMRR          MRR, any command                        same rank
   tZQLAT        ZQLATCH, any command                    same rank
   tZQCAL        ZQSTART, ZQLATCH                        same rank
   ============  ======================================  ==================

MRR occupies the data bus like a RD, so tCCD and tRTRS also apply between RD
and MRR in either order. With derating active the DERATE register is added
to tRCD, tRAS, tRPpb, tRPab, tRRD and tRC. A rule takes DERATE when
derating is in force at its earlier command (MR4 refresh rate), as the
timing counters are loaded at that command.

Bank state
----------

ACT is issued only to a closed bank, RD and WR only to the open row of an
open bank, and REFPB only to a closed bank. REFAB needs every bank of its rank
closed. PRE to a closed bank is not issued. Commands other than CBTENTER and
CBTEXIT are issued only to a rank whose CKE is high.

Refresh
-------

Each rank is refreshed per bank, or by all-bank refresh at a set point with
TREFI.ALL_BANK set. The per-bank interval is the TREFI register
scaled by the channel's refresh rate. Within a round every bank of the rank is
refreshed exactly once before any bank is refreshed again, and REFAB ends a
round. The refresh debt of a rank is the number of per-bank intervals elapsed
less the REFPB commands issued (a REFAB counts eight). The debt never exceeds
the REF_CFG.POSTPONE register, which must not be programmed above the
specification's postponement limit of eight tREFI, 64 per-bank intervals.
A write that sets POSTPONE below a rank's present debt is the one exception,
described with the all-bank fallback below.
With CTRL.REF_EN clear no refresh is issued and no debt is counted, which
is meant for bring-up only, since the device then keeps no data. A rank is
refreshed at RATE_1X until its first MR4 read, and a rate change
takes effect for the debt from the MRR that reads it. Refresh may also run
ahead of the ticks (pull-in). The counted debt never falls below -16. The
device itself can run further ahead of its elapsed intervals, because the
counted debt runs ahead of the device's own at every clock change (Refresh
across a clock change) and while DQ training refreshes at the quarter rate.

Refresh holds the banks it will refresh next in ``ref_block``. While a rank's
debt is at or below REF_CFG.URGENT, one bank of the rank is held. While the
debt is above URGENT, a second bank is held as well, so it can be closed while
the first waits for tPBR2PBR, and either may be refreshed first. A second bank
taken from the next round is refreshed only after the round ends. Below
URGENT refresh yields to traffic, so a bank held early would keep its traffic
off for a whole per-bank interval. URGENT must be programmed at least eight
below POSTPONE.

While a rank's debt is at or above URGENT and above zero, the scheduler issues
no ACT to the rank and no RD or WR to a bank of the rank held in
``ref_block``. RD, WR and PRE to the other banks of the rank go on, and the
held banks are closed by PRE. The rank's next refresh command therefore
follows within a bounded delay, counted in ``clk`` cycles from the start of
the wait to the cycle in which that REFPB or REFAB is on the PHY command
port. A wait starts in the latest of the following cycles:

- the cycle in which the rank's debt reaches URGENT (or 1 if URGENT is zero),
- the cycle after the rank's previous REFPB or REFAB is on the PHY command
  port, if the debt is then still at or above URGENT,
- the cycle after the debt reaches POSTPONE less four, from which the rank
  waits for its REFAB.

The delay is at most ``max(A, B) + tMRR + tZQLAT + 12 + N`` cycles, with the
terms given in the following table. The registers are those of the running
set point, and DERATE is counted whether or not derating is active.

.. table:: Terms of the urgent refresh bound

   =====  ===========================================================  ==============================
   Term   Value                                                        Covers
   =====  ===========================================================  ==============================
   A      max(tRAS + DERATE, tRTP + 2, tWRPRE + 2) + tRPpb + DERATE    closing the held banks, up to
          + 16                                                         eight in the all-bank fallback
   B      max(tRFCpb, tPBR2PBR, tRFCab) + 6                            a refresh of the rank still
                                                                       running
   N      number of REFPB and REFAB commands issued to the other       refresh of the other rank
          rank of the channel during the wait                          taking the command slot
   =====  ===========================================================  ==============================

The bound holds while traffic runs, outside frequency switches and training
sessions, with the registers unchanged, and when at most one MRR, one ZQSTART
and one ZQLATCH are issued to the rank during the wait. The MR4 and ZQ
intervals ensure the last when both are longer than the bound. At the
3200 MT/s figures of the scheduler unit bench (tRAS 17, tRTP 3, tWRPRE 15,
tRPpb 8, tRFCpb 36, tPBR2PBR 36, tRFCab 72, tMRR 2, tZQLAT 12, DERATE 1) the
bound is 104 cycles with N zero. A read of REF_DEBT shows the debt of an
earlier cycle, so a count started at the first read that shows the rank at
URGENT is never longer than the delay defined here.

The ACT hold is registered and compares the debt with the URGENT value of the
cycle before. In the first cycle in which REF_CFG holds a new URGENT value the
hold still follows the old one, one cycle behind the other uses of URGENT.

A rank falls back to all-bank refresh when per-bank refresh cannot keep up.
Once its debt is at least zero and within four of POSTPONE, every bank of the
rank is held in ``ref_block`` from the next cycle and no further REFPB is
issued to it. One REFAB follows as soon as every bank is closed and past its
tRPpb and tRFCpb, and per-bank refresh resumes after it. At the quarter rate
of the slowest set point tPBR2PBR fills five of the six cycles of a per-bank
interval, so any command to the rank costs it a refresh and per-bank refresh
alone falls behind under heavy traffic. The margin of four intervals covers
the closing of the held banks and a tRFCpb still running. At the nominal rate
the debt stays far below this level. Closing the next bank ahead at every
debt instead costs 16 points of efficiency at 3200 MT/s (the make test case
``throughput_sp0``, run on a copy with that refresh engine, falls from 93.3 %
to 77.2 %), so it is not used.

A write of REF_CFG.POSTPONE below a rank's present debt loses no refresh,
because the debt is kept as it is. The debt is then above the level of the
all-bank fallback, so every bank of the rank is held from the next cycle,
and REFABs follow one another ahead of traffic under the ACT hold until the
debt is below the new POSTPONE less four. Until the debt is back at or below
the new POSTPONE it stays within the POSTPONE in force before the write, and
the new limit applies from then on.

While the scheduler's head waits on a rank (``sched_head_valid`` with
``sched_head_rank``), refresh of the rank that the debt does not force
yields to it. From the next cycle the rank holds no bank in ``ref_block`` and
no REFPB to it is presented, and its banks are chosen again when the yield
ends. Refresh is forced while the debt is at or above URGENT, during a
pull-in, in the all-bank fallback and in an all-bank burst, and forced
refresh does not yield. The debt of a rank under a long head time therefore
rises to URGENT and is then paid by one REFPB per per-bank interval, each
with the ACT hold described above.

In all-bank mode (TREFI.ALL_BANK of the running set point, copied at the
timing load) no REFPB is issued. Once a rank's debt reaches URGENT every bank
is held and REFABs follow one another, each as soon as every bank is closed
and past its spacing, until a REFAB leaves the debt below eight. The fallback
near POSTPONE and the pull-in work as in per-bank mode. URGENT must then be
programmed at eight or more.

While the sequencer requests a pull-in, a rank is pulled in once its debt is
-8 or less. REFPB is then issued down to a debt of -8 and REFAB from a debt
of zero, both ahead of traffic. Under heavy traffic at the quarter rate of the
slowest set point, per-bank refresh only keeps pace with the ticks, so a rank
escalates for the rest of the request once 48 ticks of the pull-in have left
its debt above -8 and at most zero. A rank that nothing else addresses gains
one refresh in five ticks by REFPB at that rate and reaches -8 well before
then. Note that a tick which lifts the rank from -8 to -7 also counts. A rank
that REFPB brings back to -8 after every tick is pulled in for only part of
each interval, and the ranks of the two channels may then never be pulled in
in the same cycle, so such a rank escalates as well. Every bank of an
escalated rank is held from a debt of -11, and its REFAB is issued from a
debt of -8 and lands at -16. Provided the held banks close within three
intervals, the rank then stays pulled in at every later tick, so every rank
of both channels is pulled in at once.

A pull-in therefore ends within a bounded time at every set point and every
refresh rate. From a debt ``D`` at the request, every rank is pulled in
within 53 per-bank intervals plus ``(D + 8) / 4 + 2`` (rounded down) REFAB
periods, where a REFAB period is tRFCab plus the time to close every bank of
the rank (tRAS, tWRPRE and tRPpb) plus eight cycles. The bound assumes that
the scheduler closes held banks and that no MRR or ZQ calibration of the rank
is in progress. The burst limit (below) can lengthen it.

In all-bank mode a REFAB from a debt of zero leaves a rank pulled in for one
per-bank interval only, so every pull-in escalates at the request. A rank at
a debt ``D`` of -8 or more then takes one REFAB per REFAB period until its
debt is below -8, and it stays pulled in from then on under the same
assumptions. A REFAB period of ``P`` cycles adds at most ``m = P / I + 1``
ticks (rounded down) at a per-bank interval of ``I`` cycles, so every rank is
pulled in within ``(D + 8) / (8 - m)`` REFAB periods, rounded up. ALL_BANK
must be set only where ``m`` is below eight at every refresh rate, and
FSW_TIMEOUT0.PAYDOWN must cover this time at the fastest refresh rate for
the largest debt at a request. At RATE_4X ``m`` is one at every set point
of the test configuration, so a pull-in from the reset POSTPONE of 56 ends
within ten REFAB periods.

Refresh keeps every rank within the device's burst limit of 128 per-bank
refreshes, a REFAB counting eight, in any window of two tREFI. Time for the
limit is counted in steps of TREFI + 1 cycles of the set point whose clock
runs, so 16 steps are never shorter than two tREFI. TREFI must therefore not
be programmed below the device's per-bank interval (tREFI / 8) rounded down
to whole cycles. From the acknowledge to the ready either clock may run, so
no step ends, and from the ready to the timing load the requested set
point's TREFI is used, as for the tick. Each rank holds a burst credit of at
most 16. Every step adds 7 and every REFPB or REFAB takes its weight. A
refresh is offered only while the credit, less the weight of the rank's
refreshes already in the pick pipeline, covers its own weight, so a window,
which holds at most 16 step ends, sees at most 16 + 16 x 7 = 128. Otherwise
the command waits for the next step, at any debt. A forced refresh under the
ACT hold can wait in this way too. At an all-bank set point this happens
after a REF_CFG write lowers URGENT well below the debt, or after a hold-off,
and the urgent refresh bound above does not include the wait. Only refreshes
take from the credit, so a held command of weight ``W`` that starts to wait
on a credit ``C`` is offered again after at most (W - C) / 7 steps, rounded
up. While the credit is consulted, it never falls below the weight of the
rank's refreshes in the pick once it has covered them, so such a wait starts
from a credit of zero or more and spans at most two steps for a REFAB and one
for a REFPB. At RATE_1X and slower,
outside clock changes, the ticks of 17 steps and the range of the debt (-16
to POSTPONE) keep every window at 106 refreshes or fewer, so the credit is
not consulted once the channel has run in that way for 17 steps, and it may
then fall below zero.

Only an escalated pull-in runs more than eight refreshes ahead. At the
quarter rate the ticks of a step number (TREFI + 1) / (TREFI / 4), 4.1 at
SP0 to SP2 and 4.2 at SP3 of the test configuration, so a paydown gains about
2.9 refreshes per step beyond its ticks once its credit is spent, and a
paydown from 48 to -8 takes about one window. The paydowns before and after
a short session share their credit, because the clock change into a session
counts ticks that the device does not owe (Refresh across a clock change).
While the limit holds a pull-in back, every step still adds 7, so a pull-in
from a debt ``D`` ends within the bound above plus ``(D + 16) / 2.3`` steps
(rounded up) at TREFI of 24 or more, where the ticks of a step are at most
4.7. These figures are computed from the rules and were not measured. A
refresh is held back only after the rank has been refreshed faster
than 7 per step, so a refresh held back at a debt near POSTPONE needs ticks
counted at clock changes that the device does not owe, and the margin of
four intervals of the all-bank fallback is then not assured.

An MR4 read of every rank in use falls due once in MR4_INTERVAL cycles, and a
ZQ calibration of each rank in use once in ZQ_INTERVAL cycles. An interval of
zero is taken as one cycle. A channel has one MR4 read awaiting its response
and one calibration in progress at a time. The drift tracker's reads of
OSC_LO and OSC_HI may be outstanding beside the MR4 read, and every MRR is
answered in MRR order. When both ranks are due they are
served in turn, rank 0 first after reset and otherwise the rank not served
last, so a due rank is never passed over by the other rank more than once.

While a rank is in write leveling (section 15.3), refresh sends it no REFPB,
REFAB, MRR, ZQSTART or ZQLATCH. The DQ trainer marks the rank on
``dqt_lev_hold`` from the cycle in which the entry MRW is on the command port
to the cycle of the exit MRW, and a command of the rank already formed in the
refresh pick is dropped from that cycle on. The hold counts only while
``fsw_dqt_busy`` is high, because an initialization that cuts a training ends
leveling by the DRAM reset. The trainer decides the entry in a cycle in which
``ref_pending`` is low and the rank's MRW is ready, so no refresh or ZQ
command of the channel is then in the pick, no calibration is open, and
tRFCab, tMRR and tZQLAT of the rank have passed. A REFPB of the rank may
still be within tRFCpb at the entry. The ticks of a rank in leveling are
counted as usual, the refresh margin ends each leveling session, and refresh
is pulled in again before the next one.

Initialization
==============

Initialization starts when software writes CTRL.INIT_START after programming
the registers. Until it completes every AXI request waits (``awready`` and
``arready`` low). The sequence below runs on both channels together.

#. ``phyN_reset_n`` and ``phyN_cke`` are driven low once both channels are
   drained (``chan_drained``, section 16.8), and no earlier than four cycles
   after STATUS.INIT_BUSY rises. ``phyN_reset_n`` is held low for at least
   INIT_RESET cycles (exactly INIT_RESET, and one cycle when it is zero).
#. ``phyN_reset_n`` is driven high, and at least INIT_CKE cycles later
   (exactly INIT_CKE) ``phyN_cke`` is driven high for each rank in use.
#. At least INIT_CMD cycles after CKE (the first MRW is on the PHY command
   port one cycle after INIT_CMD has passed), for each rank in use: MRW FSP_WR = 0,
   MRW FSP_OP = 0, then MRW of LATENCY, NWR, ODT_DQ, ODT_CA, VREF_DQ and
   VREF_CA with the boot set point's values, each channel with its own
   VREF_CA code. Consecutive MRWs to a rank are spaced by tMRW. While DQT_STATUS.VALID of the boot set point is set, the
   VREF_DQ write of each channel and rank carries its trained code from
   DQ_VREF instead of the MR_RANKn field, as every slot write does
   (section 15.7).
#. For each rank in use: ZQSTART, ZQLATCH after tZQCAL, then tZQLAT.
#. STATUS.INIT_DONE is set, IRQ_STATUS.INIT_DONE is raised, and traffic,
   refresh, MR4 polling and periodic ZQ calibration start.

With DQT_CTRL.DQT_EN set, the boot set point is DQ-trained between steps 4
and 5 (section 15.6). Steps 1 to 4 issue only their own MRW, ZQSTART and
ZQLATCH commands. The training issues the commands of any DQ training, and
refresh and ZQ calibration run beside it, counted from the end of step 4,
because the DRAM owes refresh from then on. Refresh is held off until the
FSP_WR writes that start the training have been issued, as after a switch.
STATUS.INIT_BUSY stays high and traffic stays off until the training has
ended.

When that training fails (INIT_FAIL, section 15.6), refresh, MR4 polling and
ZQ calibration stop as well, because the DRAM holds no data after a failed
initialization. No refresh debt is counted from then on, and REF_DEBT
keeps the debt reached at the failure until the next INIT_START returns it to
zero. The refresh engine stops in this way whenever refresh neither runs
(traffic or DQ training) nor is held off by the sequencer, which happens only
after INIT_FAIL.

The boot set point's timing registers are copied into the channels when
INIT_START is written, so later register writes take effect only at the next
initialization.
CTRL.TWO_RANKS, ROW_BITS and BANK_XOR define the address map and the ranks
in use, so they must not change after INIT_START has been written.

A later write of CTRL.INIT_START runs the sequence again at the set point
being clocked, because the sequence never changes the clock. Such a start is
therefore accepted only when the BOOT_SP value that its write leaves in CTRL
names the set point being clocked (STATUS.CUR_SP), and is refused otherwise
(section 11.1). To initialize into another set point, software first
switches to it. Before the first start the PHY clocks the boot set point
(section 7.3), so the first start takes any BOOT_SP.

The DRAM reset of a later start closes every bank, so the channels treat
every bank as closed from the start of the sequence. Traffic, refresh, MR4
polling and ZQ calibration stop at the start as well. No command is on the
PHY command ports from the cycle in which ``phyN_reset_n`` and ``phyN_cke``
fall until step 3, because a command that a channel took before the stop
leaves its PHY port within the four cycles before that fall. The fall also
waits for the response of an MRR issued before the stop, which the DRAM
reset would otherwise swallow. Refreshes owed,
MR4 reads due and calibrations due or in progress are dropped, and the
refresh debt of every rank returns to zero. They start again with traffic at
INIT_DONE, as after the first sequence. The refresh rate last read from MR4
is kept.

Frequency switch
================

Switch sequence
---------------

Software programs the target set point's registers, then writes FSW_CTRL with
TARGET and REQ. The sequencer runs the steps below on both channels together.
FSW_STATUS.BUSY (and STATUS.FSW_BUSY) reads high from the cycle after the
request is written until its outcome, also for a request that is then
refused. STATUS.CUR_SP names the set point whose timing the channels last
loaded, so between an acknowledge and a tagged ready it can differ from the
set point being clocked.

#. Slot write. With traffic running, for each rank in use: MRW FSP_WR selects
   the FSP slot that is not operating, then MRW of LATENCY, NWR, ODT_DQ,
   ODT_CA, VREF_DQ and VREF_CA writes the target's values into it. The slot is
   recorded as invalid from the start of the step and as holding the target
   once the last field of the last rank is written. The MRWs are interleaved with
   traffic and meet every rule of section 5.1.
#. Refresh paydown. Refresh is pulled in until every rank in use of both
   channels is at least eight per-bank refreshes ahead of its ticks (section
   5.3). New refreshes, MR4 reads and ZQ calibrations are then held off, and
   traffic keeps running until no refresh, ZQ calibration or MRR of either
   channel is still in progress. With CTRL.REF_EN clear the step issues no
   refresh and the pull-in ends at once.
#. Drain. The blackout starts: both channels stop taking commands from their
   queues, write data and read returns in flight complete, and every rank with
   an open bank is closed by PREA. Queued requests stay queued. The step ends
   when every bank of both channels is closed and tRPab has passed.
#. FSP-OP. MRW FSP_OP selects the newly written slot on each rank in use of
   both channels. In the cycle after the last of these MRWs, the tFC timer is
   loaded and ``phy_freq_req`` is raised with ``phy_freq_sp`` set to the target.
#. Clock change. The step ends when the tFC timer has run out and a ready
   tagged with the target has been seen after the acknowledge. The request is
   then withdrawn, the target's timing registers and CA delays are loaded into
   both channels, and traffic resumes. FSW_STATUS.DONE and IRQ_STATUS.FSW_DONE
   are raised.

No DRAM command is issued between the FSP-OP writes and the resume. The
refresh tick, MR4 interval, ZQ interval and time-out counters run from the
registers of the set point whose clock is running (section 7.4).

With DQT_CTRL.DRIFT_EN set, the WRs of every rank are held after each timing
load until the rank's first measurement at that set point (section 15.5).
A request accepted while this hold is up on any rank in use of either
channel waits before step 1 until the hold has ended. Its slot write,
paydown and drain then run with the writes moving, so the blackout never
contains a wait on held writes. The hold ends within four runs of each rank
and their reads. The wait counts toward the MRW time-out, which must cover
it, and a wait that runs out aborts the switch in step 1 before any command.
The hold that follows a drift limit is not waited for, because the timing
load of the switch ends it.

Requests
--------

A request is refused when initialization has not completed, when a switch is
in progress, after a fatal failure, or when USABLE is clear for the target. A
refused request sends nothing to the DRAM and changes nothing but
FSW_STATUS.REFUSED and IRQ_STATUS.FSW_REFUSED. A request for the set point
already running completes at once with DONE and IRQ_STATUS.FSW_DONE, and sends
no command. The outcomes of requests that meet a switch in progress are listed
in the following table.

.. table:: Requests during a switch

   ==============================================  ============================
   Request                                         Outcome
   ==============================================  ============================
   AXI read or write                               accepted while queue room
                                                   remains, served at whichever
                                                   set point runs when it
                                                   issues, ordering unchanged
   second FSW_CTRL.REQ                             refused as above, the
                                                   running switch continues
   CTRL.INIT_START                                 refused (INIT_REFUSED), and
                                                   also after a fatal failure
   ECC_CTRL.EN change                              applied after the switch,
                                                   when the channels are idle
   write of the target's or running set point's    taken by the step that next
   registers                                       reads it, so software must
                                                   not write them while BUSY
   ==============================================  ============================

Frequency handshake
-------------------

The handshake carries a request with a set point, an acknowledge, and a ready
tagged with the set point being clocked. The sequencer follows these rules,
and the PHY must follow those of its side.

* A request is held high until the sequencer withdraws it, and
  ``phy_freq_sp`` is stable while it is high.
* A new request is raised only after the last one has been withdrawn and
  ``phy_freq_ack`` has been seen low.
* A ready counts for a request only in a cycle after that request's
  acknowledge was seen high, and only when ``phy_freq_ready_sp`` equals the
  requested set point. A ready with another tag is ignored and recorded in
  FSW_STATUS.ABORT_CAUSE should the step later time out.
* The PHY raises ``phy_freq_ack`` for a request after every earlier change has
  ended, and lowers it after the request is withdrawn. From the acknowledge to
  the ready of the new clock either clock may run on ``clk``, and
  ``phy_freq_ready`` may stay low for as long as the PHY needs.

After reset the PHY clocks the boot set point and keeps ``phy_freq_ready``
high with that tag.

tFC timer and time base
-----------------------

PERIOD and TFC of each set point are in units of 1/256 ns. The tFC timer is
loaded with the target's TFC and subtracts, in every cycle, the period of the
clock that runs: the old set point's before the acknowledge, the shorter of the
two between the acknowledge and the ready, and the new set point's after the
ready. The DRAM therefore always sees at least tFC.

Step time-outs count ticks of a time base that accumulates the running clock's
period in the same way, with the shorter period between acknowledge and ready,
and ticks once every 256 ns. A step whose FSW_TIMEOUTn field is ``k`` times out
at the ``k + 1``-th tick after it starts, so after more than ``256 k`` ns and at
most ``256 (k + 1)`` ns. The time-outs are listed in the following table.

.. table:: Step time-outs

   =========  ========================================================
   Field      Step timed
   =========  ========================================================
   MRW        step 1, from the request to the last slot MRW
   PAYDOWN    step 2, until every rank is pulled in
   REF_WAIT   step 2, from the hold-off until refresh is quiet
   DRAIN      steps 3 and 4, until the last FSP-OP MRW
   ACK        every request, until the acknowledge, from the cycle
              after the last FSP-OP MRW for the first request
   READY      every request, from the acknowledge until the tagged
              ready (tFC may run longer without a time-out)
   WITHDRAW   every withdrawal, until the acknowledge is low
   =========  ========================================================

The refresh debt can grow by up to POSTPONE plus eight per-bank intervals
during a blackout, so the ACK, READY and WITHDRAW time-outs and tFC must be
programmed to fit that interval at the fastest refresh rate, twice over for an
abort after FSP-OP. Between acknowledge and ready the time base counts the
shorter period while refresh counts the longer, so in that interval the debt
can grow faster than the time base runs by the ratio of the two periods,
eight between SP0 and SP3 of a 3200 to 400 MT/s configuration.

Abort and recovery
------------------

A time-out in steps 1 to 3, or in step 4 before any FSP-OP MRW, aborts before
FSP-OP. No frequency request has then been made and the clock is the old set
point, so the sequencer withdraws nothing, records the partly written slot as
invalid, releases the refresh hold-off and resumes traffic.

A time-out after the first FSP-OP MRW aborts after FSP-OP. The DRAM may now
run on the target slot's CA settings, which are not fit for the old clock, so
the sequencer returns through the recovery set point, FSW_CTRL.RECOVERY_SP,
which must be the slowest set point and is slow enough for either slot.

#. The request is withdrawn and its acknowledge awaited low.
#. Unless the old set point is the recovery set point and the PHY still
   reports it, the recovery set point is requested and its ready awaited, and
   the recovery set point's timing is loaded. The tFC timer runs from the
   request with the recovery set point's TFC.
#. When tFC has run out, MRW FSP_OP selects the old slot on each rank in use.
#. tFC is timed again from the last of these MRWs, with the recovery set
   point's TFC.
#. Unless the recovery set point is the old set point, the request is
   withdrawn, the old set point is requested and its tagged ready awaited.
#. The old set point's timing and CA delays are loaded, the refresh hold-off
   is released and traffic resumes. FSW_STATUS.ABORTED, ABORT_STEP and
   ABORT_CAUSE and IRQ_STATUS.FSW_ABORT are raised.

A time-out while returning (an acknowledge, ready or withdrawal of steps 1, 2
or 5 above) is fatal. The sequencer withdraws its request, leaves traffic
stopped and both channels quiesced, and raises FSW_STATUS.FATAL and
IRQ_STATUS.FSW_FATAL. Queued AXI requests then wait until reset, which always
recovers the controller.

FSP slots
---------

After initialization slot 0 holds the boot set point and operates, and slot 1
is invalid. FSW_STATUS shows each slot's set point, whether it is valid, and
which slot operates. A switch always writes the slot that is not operating. A
slot written only in part before an abort stays invalid until a later switch
writes it in full. A slot written in full stays recorded as holding the target
when the switch then aborts before FSP-OP.

Refresh across a clock change
-----------------------------

Between the acknowledge and the ready, refresh time advances on every edge by
the longest clock period in play, so the refresh tick counts with the
smallest per-bank interval in cycles among the running set point and every
set point requested since the acknowledge. Every tick it gives is added to the
debt. When that interval is shorter than the one in use, a tick is given at
once and the count restarts from the new interval, because the count left was
made in edges of the faster clock. From the tagged ready on, the tick counts
with the requested set point's interval. The timing load then keeps the tick
count, so no partial interval is lost and no tick is added at the load. The
MR4, ZQ and time-out counters reload from the new registers at the load. An
MR4 rate read at any time applies to the set point that runs when it is read.

The debt counted in this way is never below the device's own debt. It runs
ahead of the device by less than one per-bank interval of time per clock
change, and in addition by the time that each edge between the acknowledge
and the ready falls short of the longest period in play. This second part
grows with the number of edges of the faster clock in that interval, by up to
seven eighths of a period of the slower clock per edge between 3200 and
400 MT/s. Nothing gives the excess back, so it accumulates over clock changes.
SP0 to SP3 and back with every ready 240 ns after its request leaves the
device 65 to 67 per-bank refreshes ahead of its elapsed intervals after 16 or
17 clock changes, and at the quarter rate with 500 ns handshakes each change
from the slowest to the fastest set point adds about 30. No refresh is missed,
because the counted debt stays at or above the device's own. Refreshes beyond
the device's pull-in limit of eight tREFI earn it no further credit. The
refresh checker bounds the counted debt by POSTPONE, so the refresh margin of
a training session must cover the return to the old clock with this excess.

Blackout
--------

The blackout of a switch is measured on the PHY command ports. It runs from the
cycle after the last ACT, RD or WR issued on either channel before the FSP-OP
writes to the cycle of the first ACT, RD or WR after them, with requests queued
on both channels throughout. Its ``clk`` edges that fall outside the tFC
interval after the last FSP-OP write must number at most 64 for every ordered
pair of set points. The figure holds when the PHY runs the new clock from its
acknowledge and ends its handshake within tFC, with PHY read latencies of up
to 9 cycles, the latencies of the test set points (``switch_every_pair`` of
``make test``).

Between the acknowledge and the ready the tFC timer subtracts the shorter of
the two periods (tFC timer and time base). Every edge of a longer period in
that interval therefore leaves the timer behind real time by the difference of
the two periods. An edge of a slower old clock kept after the acknowledge adds
(P_old - P_new) / P_new edges of the new clock outside tFC, seven for each
edge of the 20 ns clock in a switch from SP3 to SP0. Step 3 completes every
read return before FSP-OP, so each cycle of read latency above 9 can add one
edge as well.

Set-point change rules
----------------------

The rules below bind the sequencer and the CA training engine, and the device
model checks them, because each one closes a case in which a command would
reach the DRAM through CA settings that do not fit the running clock or
refresh would be undercounted. While the operating slot does not hold the set
point being clocked, the only command that may reach the DRAM is MRW, and only
at the recovery set point's clock.

.. table:: Rules for switching and training

   =====================================  ==============================================
   Rule                                   Reason
   =====================================  ==============================================
   A training session ends by returning   The sweep may have shown that the target's CA
   the clock and the CA delays to the     eye is closed, so the VREF(CA) write and the
   set point it started from. Only then   CBT exit must not cross the bus at the
   are VREF(CA) written and CBT exited.   target's clock. A session stopped early by the
                                          refresh margin ends the same way.
   An abort after FSP-OP first requests   The DRAM then runs on the target slot's CA
   the recovery set point, writes FSP-OP  settings, which are not trained for the old
   back there, waits tFC, and only then   clock. The slowest set point is slow enough for
   requests the old clock.                either slot. When the old set point is the
                                          slowest, the recovery clock is the old clock.
   Between the PHY's acknowledge and its  Either clock may run in that interval, so
   ready, refresh time advances on every  counting edges at the new period alone would
   edge by the longer of the two clock    lose refreshes that fell due.
   periods, and every tick this gives is
   added to the debt.
   After the refresh debt is paid down    A refresh issued just before the blackout
   for a switch, new refreshes are held   would hold FSP-OP for up to tRFCpb, which does
   off and traffic keeps running until    not fit in the 64 cycles allowed outside tFC.
   every refresh-busy timer has expired.
   Only then does the blackout start.
   =====================================  ==============================================

CA training
===========

Sweep
-----

Each channel's training engine finds, for one rank at a time of a target set
point T, the CA delay tap and VREF(CA) code at the centre of the CA eye. Both
channels train in parallel. Taps run from 0 to 63 and VREF(CA) codes from 0 to
127. A point (tap, code) passes when each of PATTERNS patterns sent at it on
the raw CA path comes back equal to the pattern sent. The sweep has two passes,
and every tie below is broken towards the lower tap or code.

#. Coarse pass. The codes ``VREF_MIN + k * VREF_STEP`` for ``k`` from 0 while
   the code is at most VREF_MAX, at most 32 of them, are each swept over the
   taps ``0, TAP_STEP, 2 * TAP_STEP, ...`` up to 63. The window of a code is its
   longest run of consecutive passing points, from first tap ``s`` to last tap
   ``e``. The widest window over all codes, by number of points, gives the
   centre tap ``c = (s + e) >> 1``.
#. VREF choice. A code passes at ``c`` when ``s <= c <= e`` for its window.
   The longest run of consecutive codes of the coarse pass that pass at ``c``,
   from code ``v0`` to ``v1``, gives the chosen code ``(v0 + v1) >> 1``.
#. Fine pass. At the chosen code every tap from 0 to 63 is swept. Its longest
   run of passing taps, from ``s`` to ``e``, gives the delay result
   ``(s + e) >> 1`` and the width ``e - s + 1``. A window of all 64 taps is
   given as a width of 63, the largest value that CAT_WIDTH holds, and meets
   every MIN_WIDTH.

An attempt fails when no point of the coarse pass passes, when the fine width
is below MIN_WIDTH, or when its sessions complete no point (section 8.2). A
failed attempt is repeated once from the start of the coarse pass, and the
engine asserts ``chan_cat_attempt_fail`` for one cycle as the repeat starts. A second failure marks the rank failed for T, clears
FSW_CTRL.USABLE for T and raises IRQ_STATUS.CAT_FAIL. A successful attempt
stores the delay in CA_DELAY, the code in CAT_VREF and the width in
CAT_WIDTH of T, and sets the rank's TRAINED flag.

Within a point, the patterns are sent back to back and the samples may return
after any delay, in order. A change of tap is followed by DELAY_SETTLE cycles
and a change of code by VREF_SETTLE cycles without a pattern in flight before
the next pattern. The pattern sequence is free.

Sessions
--------

Training runs in sessions, so that refresh is never postponed past its limit.
A session of T for rank ``r`` of both channels runs the steps below. Steps 1
and 2 are those of a switch (section 7.1).

#. Refresh paydown, hold-off and quiet, as switch step 2.
#. Drain, as switch step 3. Traffic stops.
#. At the old clock, in the first session of a training only: MRW FSP_WR
   selects the slot that is not operating, and T's LATENCY, NWR, ODT_DQ,
   ODT_CA, VREF_DQ and T's default VREF_CA are written into it on every rank
   in use. The slot is recorded as holding T. Then CBTENTER goes to rank ``r``.
#. T is requested on the frequency handshake. Patterns start once its tagged
   ready has been seen and tFC has passed since the request.
#. Points are swept. ``phyN_ca_delay`` of rank ``r`` carries the tap under
   test and ``phyN_ca_vref`` the code under test. A point is started only
   while the debt of every rank in use of the channel is at most POSTPONE less
   CAT_CFG1.MARGIN, so a session ends after the point in progress when the
   margin runs out, or when the rank's training has ended.
#. The old set point is requested, and its ready awaited, with tFC from the
   request. The CA delay outputs return to the old set point's values.
#. At the old clock: CBTEXIT to rank ``r``, then, once the rank's training
   has ended, MRW VREF_CA with the chosen code into the slot holding T on
   each channel on which the rank passed. A channel on which the rank failed
   keeps T's default VREF_CA.
#. The refresh hold-off is released and traffic resumes.

A session stopped by the margin keeps its place (code, tap and the coarse
pass results), and the next session of that rank resumes there after refresh
has caught up.

The acknowledge-to-ready time of the PHY limits training at the quarter rate,
because refresh counts the longest period on every edge of that interval
(Refresh across a clock change). Let ``C`` be the per-bank intervals so
counted in one handshake. Between SP0 and SP3 of the test configuration a
quarter-rate interval is 6 cycles of 20 ns, so every 15 ns in which the 2.5 ns
clock runs counts one interval. A session counts ``C`` at the request to T and
again at the return. MARGIN must cover the return, that is ``C`` plus the
intervals of one point and of tFC, and a point starts only while the debt
is at most POSTPONE less MARGIN. After the paydown to -8 the debt is ``C - 8``
at the start of the sweep, plus the few intervals of the drain, the slot
writes and tFC. The
debt at the end of a session should also stay at or below 48, which keeps the
paydown after it to about one window of the burst limit (Refresh, pull-in).
Together these need ``2 C`` plus the intervals of one point to be at
most 50, so with points of up to two intervals the handshake may count at most 24
intervals, about 360 ns of acknowledge-to-ready time at the 2.5 ns clock, with
MARGIN set to ``C + 5`` or more. These figures are computed from the rules
above and were not measured. A longer handshake leaves the debt above
POSTPONE less MARGIN at the start of the sweep, so no point starts and both
attempts of the rank fail.

A MARGIN that the paydown cannot meet would otherwise stop the training for
good, so a channel's attempt also fails after four consecutive sessions in
which its engine completes no point. A point cut off because the other
channel ended the session is not completed. The count restarts at every
completed point and at the start of every attempt. The attempt fails as the
pattern run of the next session begins, exactly as an attempt without a
passing point does (section 8.1). It is repeated once, and a second failure
marks the rank failed, clears FSW_CTRL.USABLE for T, is logged and raises
IRQ_STATUS.CAT_FAIL.

The two ranks are trained one after the other, and rank 1 is not trained
once rank 0 has failed on either channel. A rank that fails on one channel
and passes on the other is committed per channel, so the passing channel gets
TRAINED, its results and its VREF_CA write. No command other than the raw
patterns reaches the DRAM while T is clocked during a session.

Refresh is held on both channels during a session, so the session ends as soon
as the engine of one channel has stopped for its margin with its rank not yet
done. The point in progress on the other channel is then dropped and sent
again in full in the next session. A channel whose rank has ended still
counts. Its margin flag (``chan_ref_margin_ok``, the flag its own engine
uses) is watched while the other channel sweeps on, and the session ends in
the same way once it falls. A channel whose ranks read a faster refresh rate
than those of the other channel is thereby kept within POSTPONE as a channel
still sweeping is.

A time-out of any handshake in a session ends the training as a switch abort
ends a switch (section 7.5), and T stays untrained. A time-out keeps the
TRAINED flags and results of ranks already committed, so T stays untrained in
the sense of CAT_CTRL.NEEDS while any rank in use lacks its flag. A time-out of a session's
paydown, refresh wait or drain ends the training as an abort before FSP-OP
ends a switch, with T untrained. The slot is recorded as invalid from the
start of the VREF_CA writes of step 7 and as holding T again once every
channel has taken them, so a time-out of these writes (the MRW field of
FSW_TIMEOUT0), which also ends the training as an abort before FSP-OP, leaves
the slot invalid and the rank uncommitted.

Start
-----

Software starts a training of T by writing CAT_CTRL with TARGET and START.
FSW_STATUS treats it as an accepted request: BUSY and LAST_TARGET are set and
DONE, ABORTED and REFUSED are cleared. It ends without DONE, or with ABORTED
after a time-out. A switch whose training fails ends with REFUSED. A time-out
of the request that returns a session to the old clock is an abort and asks
for the old clock again, and a second time-out there is fatal. A
switch to T (section 7.1) whose CAT_CTRL.NEEDS bit is set while any rank in
use lacks its TRAINED flag for T first trains T. The switch is then carried
out if training succeeded and refused otherwise. A START is refused, like a
switch request, while a switch or training runs, before initialization or
after a fatal failure.

Failure log
-----------

The sequencer reports every failed attempt to the register block for the
training-failure log, the first attempt of a rank as well as its repeat. The
engine signals that the sequencer takes for this are listed in the following
table, one bit per channel.

.. table:: Training-engine signals of the failure log and session end

   =======================  =====  =====  =========================================
   Signal                   Dir    Width  Meaning
   =======================  =====  =====  =========================================
   chan_cat_attempt_fail    in     2      one-cycle pulse: the first attempt of
                                          the rank failed and the repeat starts
   chan_cat_rank_fail       in     2      the rank failed its second attempt,
                                          valid with ``chan_cat_rank_done``
   chan_ref_margin_ok       in     2      debt of every rank in use of the
                                          channel at most POSTPONE less MARGIN
   =======================  =====  =====  =========================================

The log outputs are registered and are listed in the following table.

.. table:: Training-failure outputs of the sequencer

   ======================  =====  =====  ==========================================
   Signal                  Dir    Width  Meaning
   ======================  =====  =====  ==========================================
   fsw_cat_fail_valid      out    1      pulse: an attempt of the rank failed on
                                         at least one channel
   fsw_cat_fail_sp         out    2      set point T under training
   fsw_cat_fail_chan       out    2      bit per channel on which the attempt
                                         failed
   fsw_cat_fail_rank       out    1      rank under training
   fsw_cat_fail_retry      out    1      0 for the first attempt, 1 for the
                                         second
   ======================  =====  =====  ==========================================

A failed first attempt is logged with RETRY 0 two cycles after
``chan_cat_attempt_fail``, inside a session or between sessions. An attempt
that ends after the training has been aborted is not logged. Both channels are named in one entry when their
first attempts fail in the same cycle, and two entries can follow back to
back when they fail one cycle apart. A failed second attempt is logged with
RETRY 1 in the cycle after the sequencer takes the end of the rank's last
session, before its CBTEXIT, and names every channel on which the rank
failed. A session can end for a margin while the last point of the rank is
still completing on a channel, and the engine then reports the end of the
rank a few cycles after the session end. The entry is then given in the
cycle after the sequencer takes that report, still before the CBTEXIT,
unless the training has been aborted by then. It is also given when the
return to the old clock then times out.
Between pulses the outputs hold their values. A rank that fails therefore
gives at least two entries, and a rank whose repeat passes gives one entry
with RETRY 0 and keeps its TRAINED flag.

Address map
===========

A host byte address is decoded by bit slicing. The fields are listed from the
least significant bit in the following table.

.. table:: Address fields

   ========  =================  ============================================
   Field     Bits               Meaning
   ========  =================  ============================================
   offset    5:0                byte within the 64-byte line
   channel   6                  channel 0 or 1, so consecutive lines alternate
   column    11:7               line within the 2 KB row
   bank      14:12              bank, XORed with row bits 2:0 when BANK_XOR
   rank      15                 rank, present only when TWO_RANKS is set
   row       next ROW_BITS      row (14, 15 or 16 bits)
   ========  =================  ============================================

The device size is ``2 ^ (15 + TWO_RANKS + rows)`` bytes, where rows is 14, 15
or 16. A line at or above that size is not accessed and answers DECERR. With
16 row bits and two ranks every 32-bit address is backed.

Host ports
==========

Supported bursts
----------------

Each port accepts INCR and WRAP bursts of every legal length, size and
alignment, narrow transfers and sparse strobes. A WRAP burst accesses each line
of its window once. A WRAP burst that starts inside a line and wraps back into
it therefore writes that line once with the strobes of its first and last beats
together, or reads it once for both. A FIXED burst is served beat by
beat, each beat a single-line access to the same address. AxLOCK is ignored and
exclusive accesses are answered OKAY, which tells the master that exclusives
are not supported. AxCACHE and AxPROT are ignored. AxQOS is carried with every
line.

AxQOS raised to the port's minimum (PORT_QOS) is the line's priority level at
the arbiter of its channel, and the arbiter grants the highest level first,
round-robin among the sources at that level. A source that waits is lifted
one level for every ARB_AGE cycles it has waited, up to level 15, so it is
granted within 15 ARB_AGE periods plus one round of the eight sources at that
level, while its kind is admitted. The aging lifts only the grant, so a line
whose raised AxQOS is at least HIGH_QOS is high-QoS in the scheduler. Its commands are picked ahead of those
of other lines and after those of urgent lines and refresh, and a waiting
high-QoS line turns the bus direction towards itself (Registers).

Writes
------

W beats may arrive before their AW. A line whose strobes are all zero causes
no DRAM access. A line with every strobe set is written whole, and any other
line is written by read-modify-write inside the channel, so bytes without
strobes keep their values. B is returned in AW order across all IDs once every
line of the burst has been accepted by its channel. BRESP is DECERR when any
line of the burst lies above the device size, and OKAY otherwise. Lines of
such a burst that lie below the size are written.

Reads
-----

A read burst returns all its beats together, never interleaved with another
burst. Bursts of one ID return in AR order. Bursts of different IDs may return
in any order. RRESP is DECERR on every beat of a line above the device size,
SLVERR on every beat that carries bytes of a line in which the channel found an
uncorrectable error, and OKAY otherwise. DECERR takes priority. No beat of a
line is sent on R before all four beats of the line have returned from its
channel, because the channel may flag the error on any of them.

Ordering
--------

Requests are ordered by the cycle in which their line enters its channel
queue. The outcomes where requests meet on one address are listed in the
following table.

.. table:: Outcome of requests meeting on one address

   ==================================================  =========================
   Case                                                Outcome
   ==================================================  =========================
   read whose AR is accepted after the B of a write    returns that write's data
   to the same bytes, any ports                        or newer
   two writes from one port to the same bytes          the later AW wins
   write whose AW is accepted after the B of another   the later write wins
   write to the same bytes, any ports
   two writes from different ports overlapping in      either order, whole line
   time, same bytes                                    of one write on top
   writes to different bytes of one line, any ports    both sets of bytes land
   read overlapping in time with a write to the same   old or new data, never a
   line                                                mix within the line
   reads with different IDs, one port                  free return order
   reads with one ID, one port                         AR order
   writes, one port                                    B in AW order
   read of bytes never written                         undefined data, OKAY
   ==================================================  =========================

Registers
=========

Every register is 32 bits wide at a word address. Fields not listed read as
zero and ignore writes. A read or write of an unmapped address answers
PSLVERR, returns zero and changes nothing. A write honours ``apb_pstrb``,
except that a write of a WC register clears it whatever its data and strobes.
The reset value, the address and the bits of each access type of every
register are also given in ``sw/pdm_regs.h`` as ``PDM_REG_<NAME>``,
``PDM_REG_<NAME>_RESET`` and the masks ``_RW``, ``_RO``, ``_W1C``, ``_W1S``
and ``_WC``.

Global registers
----------------

The global registers are listed in the following table. Types are RW
(read-write), RO (read-only), W1C (write one to clear), W1S (write one to
start, reads zero) and WC (any write clears the register and the side effects
named with it, reads are plain). The reset of a read-only register that shows
a unit's state is the value that unit shows after reset.

.. table:: Global registers

   ======  ===============  ====  =======  =====================================
   Offset  Name             Type  Reset    Fields
   ======  ===============  ====  =======  =====================================
   0x000   ID               RO    0x5044   [31:0] 0x50444D43
                                  4D43
   0x004   CTRL             RW    0x0706   [0] INIT_START (W1S), [1] TWO_RANKS,
                                           [3:2] ROW_BITS (0: 14, 1: 15,
                                           2: 16, 3: 16), [4] BANK_XOR,
                                           [7:6] BOOT_SP, [8] REF_EN,
                                           [9] MR4_EN, [10] ZQ_EN
   0x008   STATUS           RO    0x0030   [0] INIT_DONE, [1] INIT_BUSY,
                                           [3:2] CUR_SP, [4] CH0_IDLE,
                                           [5] CH1_IDLE, [6] ECC_ON,
                                           [7] ECC_BUSY, [8] FSW_BUSY,
                                           [9] SCRUB_ON, [10] DQT_BUSY,
                                           [11] INIT_FAIL
   0x010   IRQ_STATUS       W1C   0        [0] INIT_DONE, [1] DECERR,
                                           [2] MR4, [3] ECC_CE, [4] ECC_UE,
                                           [5] FSW_DONE, [6] FSW_ABORT,
                                           [7] FSW_FATAL, [8] FSW_REFUSED,
                                           [9] CAT_DONE, [10] CAT_FAIL,
                                           [11] ECC_LIMIT, [12] REF_NEAR,
                                           [13] INIT_REFUSED, [14] DRIFT,
                                           [15] DQT_FAIL
   0x014   IRQ_ENABLE       RW    0        same bits as IRQ_STATUS
   0x018   DECERR_ADDR      RO    0        [31:6] line address of the last
                                           DECERR line (bits 5:0 read zero)
   0x01C   DECERR_INFO      RO    0        [1:0] port, [4] write,
                                           [31:16] DECERR lines, saturating
   0x020   SCHED_WM         RW    0x0410   [5:0] WR_HIGH, [13:8] WR_LOW
   0x024   SCHED_STARVE     RW    0x0400   [15:0] starvation threshold,
                                           cycles
   0x028   SCHED_QOS        RW    0x000C   [3:0] HIGH_QOS
   0x02C   ARB_AGE          RW    0x0040   [15:0] aging period, cycles
   0x030   PORT_QOS         RW    0        [3:0] port 0 minimum QoS,
                                           [7:4] port 1, [11:8] port 2,
                                           [15:12] port 3
   0x034   REF_CFG          RW    0x3038   [6:0] POSTPONE, [14:8] URGENT
   0x038   INIT_RESET       RW    0x2710   [23:0] cycles with DRAM reset low
   0x03C   INIT_CKE         RW    0x2710   [23:0] cycles from reset high to
                                           CKE
   0x040   INIT_CMD         RW    0x0064   [23:0] cycles from CKE to first
                                           MRW
   0x044   MR4_STATUS       RO    0x2222   [2:0] channel 0 rank 0 rate,
                                           [6:4] channel 0 rank 1,
                                           [10:8] channel 1 rank 0,
                                           [14:12] channel 1 rank 1
   0x048   ECC_CTRL         RW    0        [0] EN, ECC requested on
   0x04C   ECC_CE_LIMIT     RW    0        [15:0] LIMIT of corrected words
                                           per channel, 0 disables
                                           ECC_LIMIT
   0x050   ECC_COUNT0       WC    0        [15:0] corrected words,
                                           [31:16] uncorrectable words,
                                           channel 0, each saturating at
                                           0xFFFF. A write also clears
                                           ECC_POISON[15:0],
                                           ECC_FIRST_ADDR0 and
                                           ECC_FIRST_INFO0
   0x054   ECC_COUNT1       WC    0        as ECC_COUNT0, channel 1, with
                                           ECC_POISON[31:16] and the FIRST
                                           registers of channel 1
   0x058   ECC_CE_ADDR0     RO    0        DRAM line of the last corrected
                                           word of channel 0: [4:0] column,
                                           [20:5] row, [23:21] bank,
                                           [24] rank
   0x05C   ECC_CE_INFO0     RO    0        [7:0] syndrome, [10:8] word
                                           within the line, [12] RMW (found
                                           by a read-modify-write),
                                           [13] SCRUB (found by a scrub)
   0x060   ECC_UE_ADDR0     RO    0        as ECC_CE_ADDR0, last
                                           uncorrectable word of channel 0
   0x064   ECC_UE_INFO0     RO    0        as ECC_CE_INFO0, last
                                           uncorrectable word of channel 0
   0x068   ECC_CE_ADDR1     RO    0        as ECC_CE_ADDR0, channel 1
   0x06C   ECC_CE_INFO1     RO    0        as ECC_CE_INFO0, channel 1
   0x070   ECC_UE_ADDR1     RO    0        as ECC_UE_ADDR0, channel 1
   0x074   ECC_UE_INFO1     RO    0        as ECC_UE_INFO0, channel 1
   0x078   ECC_POISON       RO    0        [15:0] channel 0 words written
                                           with the poison pattern,
                                           [31:16] channel 1, saturating
   0x080   FSW_CTRL         RW    0xCF00   [0] REQ (W1S), [5:4] TARGET,
                                           [11:8] USABLE, one bit per set
                                           point, [15:14] RECOVERY_SP
   0x084   FSW_STATUS       RO    0        [0] BUSY, [1] DONE, [2] ABORTED,
                                           [3] FATAL, [4] REFUSED,
                                           [9:8] LAST_TARGET,
                                           [14:12] ABORT_STEP,
                                           [17:16] ABORT_CAUSE,
                                           [21:20] SLOT0_SP,
                                           [22] SLOT0_VALID,
                                           [25:24] SLOT1_SP,
                                           [26] SLOT1_VALID, [28] OP_SLOT,
                                           [31:30] FATAL_STEP
   0x088   FSW_TIMEOUT0     RW    0xFFFF   [7:0] MRW, [15:8] PAYDOWN,
                                  FFFF     [23:16] REF_WAIT, [31:24] DRAIN
   0x08C   FSW_TIMEOUT1     RW    0x00FF   [7:0] ACK, [15:8] READY,
                                  FFFF     [23:16] WITHDRAW
   0x090   CAT_CTRL         RW    0        [0] START (W1S), [5:4] TARGET,
                                           [11:8] NEEDS, one bit per set
                                           point
   0x094   CAT_CFG0         RW    0x0444   [6:0] VREF_MIN, [14:8] VREF_MAX,
                                  7C00     [19:16] VREF_STEP,
                                           [23:20] TAP_STEP,
                                           [29:24] MIN_WIDTH
   0x098   CAT_CFG1         RW    0x1004   [7:0] VREF_SETTLE,
                                  0810     [15:8] DELAY_SETTLE,
                                           [19:16] PATTERNS, [30:24] MARGIN
   0x09C   CAT_STATUS       RO    0        [0] BUSY, [2:1] TARGET, [3] RANK,
                                           [7:4] SESSIONS of the current or
                                           last training, saturating
   0x0A0   SCRUB_CTRL       RW    0        [0] EN
   0x0A4   SCRUB_INTERVAL   RW    0x0400   [23:0] cycles from one scrub's
                                           completion to the next request
   0x0A8   SCRUB_START      RW    0        [24:0] first line of a pass,
                                           laid out as ECC_CE_ADDR0
   0x0AC   SCRUB_END        RW    0x01FF   [24:0] last line of a pass
                                  FFFF
   0x0B0   SCRUB_POS0       RO    0        [24:0] line the next scrub of
                                           channel 0 reads
   0x0B4   SCRUB_POS1       RO    0        as SCRUB_POS0, channel 1
   0x0B8   SCRUB_PASSES     RO    0        [15:0] channel 0 completed
                                           passes, [31:16] channel 1,
                                           saturating
   0x0BC   SCRUB_COUNT0     WC    0        [15:0] lines written back
                                           corrected, [31:16] lines with an
                                           uncorrectable word, channel 0,
                                           saturating
   0x0C0   SCRUB_COUNT1     WC    0        as SCRUB_COUNT0, channel 1
   0x0C4   ECC_FIRST_ADDR0  RO    0        as ECC_CE_ADDR0, first corrected
                                           or uncorrectable word of channel
                                           0 since reset or the last write
                                           of ECC_COUNT0
   0x0C8   ECC_FIRST_INFO0  RO    0        as ECC_CE_INFO0 for that word,
                                           [14] UE (1 uncorrectable,
                                           0 corrected), [15] VALID
   0x0CC   ECC_FIRST_ADDR1  RO    0        as ECC_FIRST_ADDR0, channel 1
   0x0D0   ECC_FIRST_INFO1  RO    0        as ECC_FIRST_INFO0, channel 1
   0x0D4   CAT_FAIL_LOG     RO    0        last failed training attempt:
                                           [1:0] SP, [3:2] CHAN (one bit per
                                           failing channel), [4] RANK,
                                           [5] RETRY (second attempt),
                                           [31:16] failed attempts,
                                           saturating
   0x0D8   FSW_ABORT_LOG    RO    0        last abort: [2:0] STEP (as
                                           ABORT_STEP), [5:4] TARGET,
                                           [9:8] CAUSE, [31:16] aborts,
                                           saturating
   0x0DC   FSW_FATAL_LOG    RO    0        [1:0] STEP (as FATAL_STEP),
                                           [5:4] CUR_SP when the fatal
                                           state was entered,
                                           [10:8] ABORT_STEP of the abort
                                           that led to it, [16] VALID
   0x0E0   REF_DEBT         RO    0        refresh debt per rank in
                                           per-bank refreshes, two's
                                           complement: [7:0] channel 0
                                           rank 0, [15:8] channel 0 rank 1,
                                           [23:16] channel 1 rank 0,
                                           [31:24] channel 1 rank 1
   0x0E4   REF_DEBT_MAX     WC    0        as REF_DEBT, highest debt per
                                           rank since reset or the last
                                           write, never below zero
   0x0E8   REF_ALARM        RW    0x0034   [6:0] LEVEL of refresh debt,
                                           0 disables REF_NEAR
   ======  ===============  ====  =======  =====================================

Both channels are idle after reset, and every rank reads RATE_1X in
MR4_STATUS until its first MR4 read. ``irq`` is high while
``IRQ_STATUS & IRQ_ENABLE`` is not zero. Every IRQ_STATUS bit is set by its
event and cleared by writing one to it. An event in the cycle of the clear
leaves its bit set. CUR_SP names the set point whose timing the channels
last loaded. A channel is idle when it holds no request, no scrub and no
command or data in flight. Offsets 0x00C, 0x07C and 0x0EC to 0x0FC are
unmapped.

The events of the interrupt bits are listed in the following table.

.. table:: Interrupt events

   ============  ==========================================================
   Bit           Raised by
   ============  ==========================================================
   INIT_DONE     the rise of STATUS.INIT_DONE
   DECERR        every DECERR line
   MR4           a change of the refresh rate read from any rank
   ECC_CE        every corrected report
   ECC_UE        every uncorrectable report
   FSW_DONE,     the outcomes of section 7
   FSW_ABORT,
   FSW_FATAL,
   FSW_REFUSED
   CAT_DONE,     the training outcomes of section 8
   CAT_FAIL
   ECC_LIMIT     the cycle in which a channel's corrected count goes from
                 below LIMIT to LIMIT or above
   REF_NEAR      the cycle in which a rank's debt goes from below LEVEL to
                 LEVEL or above
   INIT_REFUSED  a refused CTRL.INIT_START
   DRIFT         a drift correction reaching LIMIT (section 15)
   DQT_FAIL      every failed attempt of a DQ training (section 15)
   ============  ==========================================================

A write of ECC_CE_LIMIT or REF_ALARM below the present count or debt raises
nothing, and neither does a value of 0.

CTRL.INIT_START is accepted when INIT_BUSY and FSW_BUSY are low, no fatal
switch failure is recorded and, once INIT_DONE is set, every host port and
both channels are idle. Before the
first initialization AXI requests may already wait in the ports, so the idle
condition does not apply then. After the first accepted start since reset, a
start is also accepted only when the BOOT_SP value that its write leaves in
CTRL equals CUR_SP. A refused start starts nothing and raises
INIT_REFUSED. The other CTRL fields of that write are stored either way, and
a write of BOOT_SP alone changes nothing until the next start. An accepted
start shows STATUS.INIT_BUSY from the cycle after its write.

STATUS.SCRUB_ON is set while the scrubber of either channel walks, that is
while SCRUB_CTRL.EN, ECC_ON and INIT_DONE are set and neither FSW_BUSY nor
ECC_BUSY is.

The FSW_STATUS fields follow the switch outcomes of section 7. An accepted
request clears DONE, ABORTED and REFUSED and sets BUSY and LAST_TARGET. DONE is
set when the last accepted request ended at its target and ABORTED when it
ended back at the old set point. REFUSED is set by a refused request and does
not change the other fields. An accepted request also clears ABORT_STEP and
ABORT_CAUSE. ABORT_STEP names the step whose time-out caused
the abort (1 MRW, 2 PAYDOWN, 3 REF_WAIT, 4 DRAIN, 5 ACK, 6 READY), and
ABORT_CAUSE is 1 for a plain time-out and 2 when a ready with another tag had
been seen in that step. An abort after a failed DQ training of the target
(section 15) has ABORT_STEP 7 (DQT) and ABORT_CAUSE 3. FATAL_STEP names the
return step that failed (1 ACK, 2 READY, 3 WITHDRAW). The slot fields are zero until initialization writes
slot 0. FSW_ABORT_LOG and FSW_FATAL_LOG take their fields from FSW_STATUS and
CUR_SP (the set point whose timing was last loaded) in the cycle in which
FSW_ABORT or FSW_FATAL is raised.

The scheduler turns to writes when the queued write count reaches WR_HIGH and
back to reads when it falls to WR_LOW, or earlier when the current direction
has nothing ready or a starved or high-QoS request waits in the other
direction. A request whose AxQOS, raised to its port's minimum, is at least
HIGH_QOS is high-QoS. A request that has waited the starvation threshold
becomes urgent. Refresh takes priority over traffic to a bank once the rank's
debt reaches URGENT.

Error logs
----------

A report counts the words of its kind in one read beat and overwrites the
channel's ADDR and INFO registers of that kind with the higher-numbered word
of the beat. A report of a scrub's read has SCRUB set and RMW clear.
ECC_FIRST_ADDRn and ECC_FIRST_INFOn take the first report of either kind
after reset or after a write of ECC_COUNTn and then hold until the next such
write. When a corrected and an uncorrectable report of one channel arrive in
the same cycle, the uncorrectable one is taken. A report in the cycle of a
write of its WC register is counted after the clear, so it is never lost.

SCRUB_COUNTn counts each completed scrub of channel n that issued its write
(a corrected line) in [15:0] and each one whose line had an uncorrectable
word in [31:16]. One scrub can count in both halves. SCRUB_PASSES and the
counts of the training and switch logs are cleared only by reset.

Set-point registers
-------------------

Set point ``s`` (0 to 3) has a block of registers at ``0x100 + 0x40 * s``,
listed in the following table. Timing fields are 8-bit cycle counts unless a
width is given. PERIOD and TFC are in units of 1/256 ns. Every field of TIM0
to TIM5, TZQCAL, TREFI, MR4_INTERVAL, ZQ_INTERVAL, PERIOD and TFC resets to
its largest value, and MR_RANK0, MR_RANK1 and VREF_CA reset to zero.

.. table:: Set-point registers

   ======  ============  ====  ==================================================
   Offset  Name          Type  Fields
   ======  ============  ====  ==================================================
   0x00    TIM0          RW    [7:0] tRCD, [15:8] tRPpb, [23:16] tRPab,
                               [31:24] tRAS
   0x04    TIM1          RW    [7:0] tRC, [15:8] tRRD, [23:16] tFAW,
                               [31:24] tRTP
   0x08    TIM2          RW    [7:0] tWRPRE, [15:8] tCCD, [23:16] tRTRS,
                               [31:24] tRTW
   0x0C    TIM3          RW    [7:0] tWTR, [15:8] tWTRR, [23:16] tMRW,
                               [31:24] tMRD
   0x10    TIM4          RW    [7:0] tRFCpb, [15:8] tRFCab, [23:16] tPBR2PBR,
                               [31:24] tMRR
   0x14    TIM5          RW    [7:0] tZQLAT, [15:8] WL, [23:16] DERATE
   0x18    TZQCAL        RW    [15:0] tZQCAL
   0x1C    TREFI         RW    [15:0] per-bank refresh interval at RATE_1X,
                               [16] ALL_BANK, all-bank refresh
   0x20    MR4_INTERVAL  RW    [23:0] cycles between MR4 reads
   0x24    ZQ_INTERVAL   RW    [23:0] cycles between ZQ calibrations of a rank
   0x28    PERIOD        RW    [15:0] clk period
   0x2C    TFC           RW    [15:0] tFC
   0x30    MR_RANK0      RW    [7:0] LATENCY, [15:8] NWR, [19:16] ODT_DQ,
                               [23:20] ODT_CA, [30:24] VREF_DQ
   0x34    MR_RANK1      RW    as MR_RANK0, for rank 1
   0x38    VREF_CA       RW    [6:0] rank 0 VREF(CA), [14:8] rank 1 VREF(CA)
   0x3C    CA_DELAY      RW    [5:0] channel 0 rank 0 CA delay tap,
                               [13:8] channel 0 rank 1, [21:16] channel 1
                               rank 0, [29:24] channel 1 rank 1
   ======  ============  ====  ==================================================

WL must be at least 2. CA_DELAY and ALL_BANK reset to zero. ALL_BANK must be
set at every set point at which per-bank refresh does not meet the per-bank
condition of the scheduler description (section Urgency and starvation bound)
at the quarter rate with derating, because the scheduler's starvation bound
then has no finite value. In the test configuration that is SP1 to SP3.

Training results
----------------

Set point ``s`` has three training result registers at ``0x200 + 0x10 * s``,
listed in the following table, beside its CA_DELAY. Rank ``r`` of channel
``c`` is index ``2c + r``. They are written by training and may be written by
software, which is how trained values are restored without training. Every
field resets to zero. Offsets 0x20C, 0x21C, 0x22C and 0x23C are unmapped, and
so is every offset from 0x240 up that section 15.7 does not list.

.. table:: Training result registers

   ======  ============  ====  ==================================================
   Offset  Name          Type  Fields
   ======  ============  ====  ==================================================
   0x00    CAT_VREF      RW    [6:0] index 0 VREF(CA), [14:8] index 1,
                               [22:16] index 2, [30:24] index 3
   0x04    CAT_WIDTH     RW    [5:0] index 0 fine window width, [13:8]
                               index 1, [21:16] index 2, [29:24] index 3
   0x08    CAT_FLAGS     RW    [3:0] TRAINED per index, [7:4] FAILED per
                               index
   ======  ============  ====  ==================================================

When TRAINED is set for a rank, switch step 1 writes its CAT_VREF code as
VREF_CA instead of the VREF_CA register's default.

Errors
======

The outcome of each error is given in the following table. Every ECC report
also updates the channel's ECC_FIRST registers when they hold no report.

.. table:: Error outcomes

   ============================================  ===================================
   Error                                         Outcome
   ============================================  ===================================
   line above the device size                    DECERR on its beats or in B, no
                                                 DRAM access, DECERR_ADDR and
                                                 DECERR_INFO updated, IRQ_STATUS
                                                 DECERR raised
   APB access to an unmapped address             PSLVERR, no effect
   refresh rate change read by MR4 polling       MR4_STATUS updated, IRQ_STATUS
                                                 MR4 raised
   line in the carve-out with ECC on             as a line above the device size
   corrected ECC error (read or                  data corrected, ECC_COUNT and
   read-modify-write)                            ECC_CE registers updated,
                                                 IRQ_STATUS ECC_CE raised
   uncorrectable ECC error on a read             SLVERR on every beat of the
                                                 line, ECC_COUNT and ECC_UE
                                                 registers updated, IRQ_STATUS
                                                 ECC_UE raised
   uncorrectable ECC error in a                  word poisoned unless fully
   read-modify-write                             overwritten, logged as above
                                                 with the RMW bit
   corrected ECC error found by a scrub          line written back corrected,
                                                 logged as a corrected error with
                                                 the SCRUB bit, SCRUB_COUNT[15:0]
                                                 counted
   uncorrectable ECC error found by a scrub      logged as an uncorrectable error
                                                 with the SCRUB bit,
                                                 SCRUB_COUNT[31:16] counted, the
                                                 word poisoned if the line is
                                                 written back for a corrected
                                                 word, otherwise left as it is
   word written with the poison pattern          ECC_POISON of the channel counted
   corrected count of a channel reaching         IRQ_STATUS ECC_LIMIT raised
   ECC_CE_LIMIT
   refresh debt of a rank reaching               IRQ_STATUS REF_NEAR raised
   REF_ALARM.LEVEL
   CTRL.INIT_START while initialization or a     nothing starts, IRQ_STATUS
   switch runs, after a fatal failure, or after  INIT_REFUSED raised
   initialization while a port or a channel is
   busy
   failed training attempt of a rank             CAT_FAIL_LOG updated
   failed DQ training attempt of a rank          DQT_FAIL_LOG updated, IRQ_STATUS
                                                 DQT_FAIL raised
   second DQ training failure of a switch        USABLE of the target cleared,
   target                                        return to the old set point,
                                                 IRQ_STATUS FSW_ABORT raised
   second DQ training failure at                 STATUS.INIT_FAIL set, traffic
   initialization                                stays off
   second DQ training failure of a               VREF(DQ) written back, STALE of
   retraining                                    the set point set
   drift correction reaching LIMIT               STALE of the running set point
                                                 set, IRQ_STATUS DRIFT raised
   switch abort                                  FSW_ABORT_LOG updated, IRQ_STATUS
                                                 FSW_ABORT raised
   switch fatal failure                          FSW_FATAL_LOG set, IRQ_STATUS
                                                 FSW_FATAL raised
   ============================================  ===================================

Inline ECC
==========

Code
----

With ECC on, every 64-bit data word is protected by one check byte of a
(72,64) SECDED Hsiao code. Word ``w`` (0 to 7) of a line is bytes ``8w`` to
``8w+7``, so beat ``b`` holds words ``2b`` and ``2b+1``. Bit ``i`` of a word
is bit ``i mod 8`` of byte ``i / 8``. The parity-check column of each bit is
an 8-bit value, given in the following table. Check bit ``j`` of the code is
the XOR of every data bit whose column has bit ``j`` set.

.. table:: Parity-check columns

   ==============  ==========================================================
   Bit             Column
   ==============  ==========================================================
   data 0 to 55    the 3-element subsets of {0, ..., 7} in lexicographic
                   order, bit ``k`` set for each element ``k``: data 0 is
                   0x07, data 1 is 0x0B, data 2 is 0x13, data 55 is 0xE0
   data 56 to 63   0x1F rotated left by ``i - 56`` within 8 bits: 0x1F, 0x3E,
                   0x7C, 0xF8, 0xF1, 0xE3, 0xC7, 0x8F
   check 0 to 7    ``1 << j``
   ==============  ==========================================================

The syndrome of a stored word is the check byte computed from its data XOR
its stored check byte. A zero syndrome is no error. A syndrome equal to the
column of one bit is a corrected error, and that bit is flipped (a check bit
in error leaves the data unchanged). Every other syndrome is an uncorrectable
error. All-zero data with an all-zero check byte is a valid word. The poison
pattern is the check byte of the stored data XOR 0x03, which always decodes as
uncorrectable.

Carve-out
---------

With ECC on, the top eighth of the rows of every bank holds check bytes. A
host line whose three most significant row bits within ROW_BITS are all ones
lies in the carve-out and answers DECERR like a line above the device size.
The check bytes of one data line fill one 8-byte sector, so one 64-byte ECC
line covers the eight data lines of one row whose column differs only in bits
2:0. For a data line at rank ``r``, bank ``b``, row ``row`` (``n`` row bits)
and column ``c``, the ECC line and sector are given in the following table.

.. table:: ECC line of a data line

   ==========  ============================================================
   Field       Value
   ==========  ============================================================
   rank        ``r``
   bank        ``b ^ 4``
   row         ``{3'b111, row[n-1:3]}``, ``n`` bits
   column      ``{row[2:0], c[4:3]}``
   sector      ``c[2:0]``, bytes ``8 * c[2:0]`` to ``8 * c[2:0] + 7`` of the
               ECC line, byte ``w`` of the sector for word ``w``
   ==========  ============================================================

The bank is the bank after BANK_XOR. Since the ECC line lies in the other half
of the banks, a fill never closes the row that its data line needs.

Host-visible behaviour
----------------------

Corrected errors are invisible to the host. An uncorrectable error in any word
of a line answers SLVERR on every R beat that carries bytes of that line. A
partial write over a line read with an uncorrectable word writes the poison
pattern for that word unless the write's strobes cover all eight of its bytes,
so later reads of the word still answer SLVERR. B has already been returned
for such a write, so the error reaches software through the ECC log and
interrupt. A full write of a word clears its poison. Reads of memory never
written are undefined and may answer SLVERR. The outcomes are listed in the
following table.

.. table:: ECC outcomes seen by the host

   ================================================  =========================
   Case                                              Outcome
   ================================================  =========================
   read of a line with one bit in error per word     data corrected, OKAY,
   (data or check byte)                              CE counted and logged
   read of a line with an uncorrectable word         SLVERR on every beat of
                                                     the line, UE logged
   partial write over an uncorrectable word, not     word poisoned, UE logged
   covering all its bytes                            with the RMW bit
   partial write covering all bytes of that word     word rewritten, no error
   full write                                        every word rewritten
   access to the carve-out                           DECERR, no DRAM access
   ================================================  =========================

Every RD of a line with ECC on decodes all eight words, so a read that returns
only part of a line counts and logs every damaged word of the line, and each
beat of a FIXED burst counts again. A read-modify-write also decodes all eight
old words and counts and logs each damaged one with the RMW bit, including a
word that its strobes cover, which is then rewritten without error. The ADDR
registers of the ECC log hold the data line, with the bank after BANK_XOR,
never the ECC line.

Turning ECC on and off
----------------------

ECC_CTRL.EN requests the mode and STATUS.ECC_ON shows the mode in force. A
write of EN that differs from ECC_ON raises STATUS.ECC_BUSY from the cycle
after its APB access phase until the change is in force. While ECC_BUSY is
high the ports accept no AR or AW. An AR or AW presented in the cycle after the
write is therefore already held. The ports go on taking W beats into their W
buffer, which holds 4 beats per port, and a W beat beyond those waits until
its AW has been accepted. A write of EN made while a change is pending is
applied as a second change once the first is in force, and ECC_BUSY stays
high in between.

The change waits only for the requests accepted before ECC_BUSY rose. A port
is idle once every AW it has accepted has had its B handshake and every AR its
last R handshake. W beats taken ahead of their AW are not a request and never
keep a port busy, so a master may hold its AW until its W beats have been
taken. A channel is idle as STATUS.CH0_IDLE and CH1_IDLE define it. The change
counts from the first of two consecutive cycles of ECC_BUSY in which every
port and both channels are idle, and completes within the bounds listed in the
following table.

.. table:: Completion of an ECC mode change

   =========  ==============================================================
   Change     Completion
   =========  ==============================================================
   off to on  both ECC line caches invalidated, ECC_ON set in the third
              cycle and ECC_BUSY cleared in the fourth cycle after the first
              of the two idle cycles
   on to off  every dirty ECC line written back to the carve-out (at most 16
              per channel) and both caches invalidated, then ECC_ON cleared
              in the second cycle and ECC_BUSY in the third cycle after the
              first of two consecutive idle cycles that begin once both
              channels have finished the flush
   =========  ==============================================================

Two idle cycles are needed because a scrub granted in the cycle of the EN
write reaches its channel one cycle later and is not shown by a single idle
cycle. No master can delay the pair, because the ports take no request while
ECC_BUSY is high. Refresh, ZQ and MR4 commands lower CH0_IDLE or CH1_IDLE
while they are in flight and can move the pair later.

A write burst takes the mode in force when its AW is accepted, for the
carve-out check of each line (DECERR) and for its check bytes, whether its W
beats were taken before or after the change. A request accepted before
ECC_BUSY rose completes in the old mode. Before ECC is turned on again,
software must write zero to the data region and to the carve-out (a zero line
with zero check bytes is valid), because check bytes left from earlier use do
not match data written with ECC off.

ECC line cache
--------------

Each channel holds 64 ECC lines in a cache, with one valid and one dirty bit
per sector and a pin count per line. A data row uses four ECC lines of its
channel, so the cache holds the ECC lines of an open row in each of the 16
banks of a channel, and traffic that stays within open rows keeps its ECC
lines resident. A sector is always written whole, so the
bytes of a sector are valid and dirty together. Every line admitted with ECC
on pins its ECC line until its last command has issued, and a scrub that
issues no WR until its merge report. A read or
read-modify-write whose sector is not valid needs an ECC fill, a read of the
ECC line into the cache. At most one fill per cache line is in flight, and
later users of the line wait for it. A fill writes only the sectors that are
still invalid when its data arrives. A full write needs no fill.

A miss takes an unpinned victim. Each line has a recent bit, which is set
whenever a line is admitted against it. Among the unpinned lines the victim
is chosen from the first non-empty group in this order: lines without the
recent bit and without dirty sectors, lines without the recent bit, lines
without dirty sectors, and all of them. Within a group the choice is round
robin. In a cycle with no unpinned line left that lacks the recent bit, the
recent bits of all unpinned lines are cleared. A flush takes dirty lines only
and ignores the recent bits. A dirty victim is copied into a merge line and written back by an
ECC write-back entry, as a plain WR when every sector is valid and otherwise
as a RD of the ECC line followed by a WR in which the cache's valid sectors
take precedence. Check bytes are written into the cache when a WR issues and
read from it into the read's tracking record when a RD issues, so the cache
always matches the DRAM contents in command order.

A sector write that meets a fill beat on its cache bank waits in the
channel's sector-write queue, and no WR of the channel is accepted while the
queue is nearly full (section 16.6). Counted from its first cycle, this WR
hold lasts at most two cycles more than the number of its cycles in which a
fill beat writes the bank of the queue's head, so it ends within two cycles of
the end of a run of fill beats.

Scrubber
========

Each channel has a scrubber (``pdm_scrub``) that reads the channel's data
lines one after the other. A scrub reads a line, corrects it through the ECC
unit and writes it back only when a word was corrected, so a single-bit error
is removed before a second error in the same word makes it uncorrectable. A
channel has at most one scrub in flight, so scrubbing takes little bandwidth
and never starves host traffic.

Operation
---------

A scrubber walks in unpaused cycles, in which SCRUB_CTRL.EN, STATUS.ECC_ON and
STATUS.INIT_DONE are set and no pause is in force. STATUS.SCRUB_ON shows this
condition one cycle later. The scrubber requests the line held in its position
register (SCRUB_POSn), and the arbiter grants it as a SCRUB line. The position
is advanced to the next line of the walk by the grant, so SCRUB_POSn shows the
line that the next scrub reads from the cycle after the grant. When the scrub
completes (``chan_scrub_done_valid``), the interval starts, and the next
request follows when it has run out.

The position is 0 after reset (the reset value of SCRUB_START) and is loaded
with the first line of a pass in the cycle in which SCRUB_CTRL.EN goes from 0
to 1. It is kept while EN is low, while ECC is off and during a pause, so the
walk resumes where it stopped. A new SCRUB_END applies from the next step of
the walk, and a new SCRUB_START from the end of the current pass or the next
EN rise. CTRL.ROW_BITS and CTRL.TWO_RANKS must not change while EN is set.

Walk order
----------

A line is named ``{rank, bank, row, col}`` in the layout of ECC_CE_ADDR, with
the bank as the DRAM sees it (after BANK_XOR). The walk visits the usable
lines in ascending order of this 25-bit value. A line is usable when its row
lies within ROW_BITS and outside the carve-out (its three most significant
row bits within ROW_BITS are not all ones) and its rank is 0 or TWO_RANKS is
set. The scrubber never requests any other line. The step from one line to
the next is given in the following table.

.. table:: Walk steps

   =============================================  ==============================
   Line just granted                              Next line
   =============================================  ==============================
   column below 31                                column + 1
   column 31, next row usable                     row + 1, column 0
   column 31, next row in the carve-out or        row 0, column 0 of bank + 1,
   above ROW_BITS                                 or of bank 0 of rank 1 after
                                                  bank 7 of rank 0 with
                                                  TWO_RANKS set
   last usable line of bank 7 of the last rank    first line of the pass
   at or below SCRUB_END, with the next line      first line of the pass
   above SCRUB_END
   =============================================  ==============================

The first line of a pass is SCRUB_START, with its rank bit taken as 0 when
TWO_RANKS is clear. A START that is not usable moves on to row 0, column 0
of the next bank, and a START in the carve-out of bank 7 of the last rank
moves on to line 0. A pass therefore covers every usable line from START to
END. An END in the carve-out closes the pass at the last usable row of its
bank. When START lies above END, the pass runs from START to the last usable
line of the device.

A pass ends with the scrub of its last line. ``scrub_pass_done`` pulses in
the cycle after that scrub completes, and SCRUB_PASSES counts it then.

Interval
--------

The interval is counted in unpaused cycles. Cycles in which the scrubber is
paused or disabled or ECC is off do not count, and the count resumes where it
stopped. Counting starts at a completion of a scrub or at the rise of EN, in
the cycle ``d`` of that event, as given in the following table.

.. table:: Request after a completion or EN rise in cycle d

   ===================  =====================================================
   SCRUB_INTERVAL       Request raised in
   ===================  =====================================================
   0                    cycle ``d+1``, or, when cycle ``d`` is paused, the
                        cycle after the first unpaused cycle
   N of 1 or more       the cycle after the N-th unpaused cycle from ``d+1``
                        on
   ===================  =====================================================

With every cycle unpaused a request is raised in cycle ``d+1+N``. A rise of
EN while a scrub is still in flight reloads the position only, and the
interval starts when that scrub completes.

Arbitration
-----------

``pdm_arb`` takes the scrub as a ninth source of the lowest priority. The
scrub is granted in a cycle in which no host line is granted,
``sched_ready_scrub`` is high and no write is sending beats 1 to 3. Once a
scrub request has waited ARB_AGE cycles (an ARB_AGE of 0 counts as 1), it is
granted ahead of every host line in the next cycle in which
``sched_ready_scrub`` is high and no write beat train is in progress, and no
host line is granted in that cycle. The aging of the host lines is not reset
by such a cycle. A granted scrub is presented to the channel as a line with
``arb_req_kind`` = SCRUB (5), port 0, slot 0, QoS 0 and no beats.

The arbiter also drives the registered ``arb_scrub_aged`` to the channel. It
is high from the cycle in which the request has waited ARB_AGE cycles up to
and including the cycle of its grant, and it falls when the request is
withdrawn. While it is high with ECC on, the channel holds its host credits
low from the next cycle on, so its pool drains until ``sched_ready_scrub``
can be shown. Host traffic therefore never starves a scrub, and an aged scrub
is granted within the bound given in the scheduler datasheet (section
Urgency and starvation bound).

The signals of ``pdm_scrub`` are listed in the following table. The arbiter
takes the request and returns ``arb_scrub_ready``, and it takes
``sched_ready_scrub`` (a SCRUB granted now will be admitted) from the
channel.

.. table:: Scrubber signals

   =====================  =====  =====  ============================================
   Signal                 Dir    Width  Meaning
   =====================  =====  =====  ============================================
   scrub_req_valid        out    1      scrub request, held until granted or paused
   scrub_req_rank         out    1      line of the request, the position
   scrub_req_bank         out    3      bank after BANK_XOR
   scrub_req_row          out    16
   scrub_req_col          out    5
   arb_scrub_ready        in     1      granted in this cycle
   chan_scrub_done_valid  in     1      the scrub in flight has completed
   scrub_pos              out    25     SCRUB_POSn
   scrub_pass_done        out    1      pulse, one pass completed
   scrub_on               out    1      registered SCRUB_ON of the channel
   =====================  =====  =====  ============================================

The request is registered, but it is masked in every paused cycle, so a
scrub is never granted in a paused cycle.

Pause
-----

The scrubber is paused while a switch or a training is requested or running
(STATUS.FSW_BUSY), while an ECC mode change is pending (STATUS.ECC_BUSY), and
while initialization is not done, from the cycle in which a CTRL.INIT_START
write takes effect. During a pause no scrub is granted. A request not yet
granted is withdrawn, and it is raised again in the cycle after the first
unpaused cycle. A scrub already granted completes like any admitted entry. The
switch blackout drains it, and an ECC mode change or a second initialization
waits for the channel to become idle.

Races
-----

A scrub counts as a write in the hazard compare of the channel, so a scrub and
a host write of the same line are ordered by their admission. A host write
admitted after a scrub waits for the scrub's final event (its WR, or the
merge report when no WR is needed), so the host's data is what stays. A scrub
admitted after a host write waits for that write, then reads and keeps the
host's data. A channel with a scrub in flight is not idle, so its
STATUS.CH0_IDLE or CH1_IDLE bit is low from the admission of the scrub to its
completion.

DQ training and drift tracking
==============================

Each channel has two byte lanes. Lane 0 carries DQ 7 to 0 and lane 1 DQ 15
to 8. In every 128-bit data beat, DRAM beat ``k`` (0 to 7) occupies bits
``16k+15`` to ``16k``, and lane 0 is the low byte of it. For each rank and
lane the PHY holds four settings, driven by the controller and static between
updates: a write-leveling DQS delay, a write DQ delay, a read DQ delay and a
read VREF code. Rank ``r`` lane ``l`` is field ``2r+l`` of each lane port
(``phyN_lane_wr_delay[6(2r+l) +: 6]``, ``phyN_lane_rd_vref[7(2r+l) +: 7]``).
The device holds VREF(DQ) per rank in each FSP slot, one code for both lanes.

DQ training of set point T runs at T's clock with the device operating on T.
For each rank it runs write leveling, the read eye, the write eye and an
oscillator baseline. The results are kept per set point, channel, rank and
lane, with one valid and one stale flag per set point. Tracking then follows
the write path while traffic runs. Training and tracking are enabled by
DQT_CTRL. While DQT_EN is 0, no switch, initialization or retraining trains
DQ, and the lane ports carry the result registers of the running set point as
software wrote them.

Lane ports
----------

The lane ports take the running set point's results at every timing load
(section 7), and the write DQ delay adds the rank's drift correction. With
DQT_CTRL.DQT_EN clear they carry, from each timing load, the result registers
of the running set point as software wrote them. During
DQ training the fields of the rank under training carry the point under test.
A write DQ delay changes at any other time only in an update window
(section 15.5).

MPC commands
------------

The multi-purpose command (MPC, code 14) names its operation on
``phyN_cmd_mrf``. The operations are listed in the following table.

.. table:: MPC operations

   =====  ==========  ==========================================================
   Code   Name        Effect
   =====  ==========  ==========================================================
   0      RDDQ_CAL    one line of the read calibration pattern returns on the
                      read data path with the latency of a RD
   1      WR_FIFO     the four beats driven at ``WL`` after the command are
                      written into the device's write FIFO (one line)
   2      RD_FIFO     the line last written by WR_FIFO returns like a RD
   3      OSC_START   the rank's DQS interval oscillator starts counting
   4      OSC_STOP    the oscillator stops, and its count can be read by MRR
                      of OSC_LO and OSC_HI
   =====  ==========  ==========================================================

RDDQ_CAL, WR_FIFO and RD_FIFO are issued only while every bank of the rank is
closed and the rank is not in write leveling. They use the data bus and its
spacing exactly as a RD (RDDQ_CAL, RD_FIFO) or a WR (WR_FIFO) does. OSC_START
and OSC_STOP may be issued with banks open and are spaced as an MRW of the
rank. An MRR of OSC_LO or OSC_HI follows the MRR rules and comes after an
OSC_STOP of its rank.

The read calibration pattern is set by MRW of RD_PAT_A and RD_PAT_B. In the
returned line, 16-bit word ``i`` (0 to 31, word ``i mod 8`` of beat ``i / 8``)
holds on each lane the byte ``{8{RD_PAT_A[i mod 8]}} ^ RD_PAT_B``.

The line of a WR_FIFO is the project's FIFO pattern of the 8-bit seed carried
on ``phyN_cmd_mrv``. Word 0 is ``{seed, ~seed}`` and word ``i+1`` is word
``i`` shifted right by one and XORed with 16'hB400 when bit 0 of word ``i``
was set (``PDM_FIFO_LFSR_TAPS``). The device stores what it samples and
returns it on RD_FIFO.

Write leveling
--------------

MRW of WR_LEV with value 1 enters write leveling on a rank whose banks are
closed, and value 0 leaves it. While a rank is in leveling, the device accepts
no command to it except the MRW that leaves leveling, so refresh, MRR and ZQ
calibration of that rank wait. Each cycle of ``phyN_wl_pulse`` sends one DQS
pulse on both lanes of the rank in leveling, at each lane's DQS delay, and the
PHY later returns the CK level sampled on each lane with ``phyN_wl_valid``,
one return per pulse and in order.

A tap reads high on a lane when every one of LEV_SAMPLES samples taken at it
is 1. The leveling result of a lane is the first tap of the first run of
LEV_RUN consecutive taps that read high, sweeping from tap 0 upward with step
one. A lane with no such run fails the step.

Leveling runs in sessions, as CA training does (section 8). Each session
starts after refresh has been pulled in, and the pull-in is held until the
entry MRW. A tap, which begins with its LEV_SETTLE wait, is started only
while ``ref_margin_ok`` is high. When the margin runs out the engine leaves
leveling after the current tap, pulls refresh in again, enters leveling
again and resumes at the saved tap. Every session therefore runs at least
one tap. A tap starts at a debt of at most POSTPONE less MARGIN, or as the
first tap of a session from the pulled-in debt of -8 or below.

From its start, a tap, its exit MRW and the cycles until the rank's first
refresh can reach the command port must end within POSTPONE. The count is
taken in per-bank intervals of the quarter rate, which refresh uses
throughout DQ training, and a later tap counts from the cycle before its
start because ``ref_margin_ok`` is registered. Refresh keeps the rank out of
its pick in the cycle of the exit MRW and the next, and a refresh picked after
that reaches the port two cycles later. The rank's first refresh can
therefore reach the port max(4, tMRD) cycles after the exit MRW, or one cycle
later when a refresh of the other rank is picked first. MARGIN must cover a
tap and these max(4, tMRD) + 1 cycles, unless no tap but the first of a
session can start. Software sets MARGIN, LEV_SETTLE and LEV_SAMPLES to meet
this rule, and the design does not enforce it.

At SP3 of the test configuration a quarter-rate interval is 6 cycles and
tMRD is 3 cycles. A tap of LEV_SETTLE 255 and LEV_SAMPLES 15, with the
leveling latency of 6 cycles of the testbench's PHY, runs 282 cycles from the
entry MRW or the tap's start to the exit MRW, and the rank's first refresh
can reach the port 5 cycles later. The count is therefore at most 48
intervals. With MARGIN 40 only the first tap of a session starts, from a
debt of -16 to -8 under the all-bank pull-in, because the debt is at least
30 when that tap ends. The debt at the rank's first refresh after the session
is then at most 40. These figures are computed from the settings and were
not measured.

Read and write eyes
-------------------

A point passes on a lane when every byte of the lane matches in every line
of the point. A read-eye point issues PATTERNS RDDQ_CAL commands. A write-eye
point issues PATTERNS pairs of a WR_FIFO with a new seed and a RD_FIFO. The
data of these reads returns on the normal read path, tagged by its tracking
record, and reaches the trainer only. It never passes the ECC decoder and is
never counted as an ECC error.

The read eye is swept in two dimensions per lane, as CA training sweeps CA
delay and VREF(CA) (section 8), with the PHY read VREF code of each lane in
place of VREF(CA). The coarse pass steps the read VREF code from RD_VREF_MIN
to RD_VREF_MAX by RD_VREF_STEP and the delay from 0 to 63 by TAP_STEP, and
records each lane's longest passing run of taps at each code. For each lane,
the centre tap of its widest coarse window is taken, the codes whose window
holds that tap form runs, and the lane's code is the middle of the longest
run (the lower middle of an even run). A fine pass at each lane's code steps
the delay by one, and the lane's delay is the middle of its longest run of
passing taps. The fine window must be at least MIN_WIDTH taps wide.

The write eye is swept the same way, with the rank's VREF(DQ) written by MRW
of VREF_DQ (WR_VREF_MIN to WR_VREF_MAX by WR_VREF_STEP) and the write DQ delay
of both lanes stepped together. Because VREF(DQ) is one code per rank, the
code is the middle of the longest run of codes at which both lanes pass at
the centre taps of their own widest coarse windows. The fine pass at that
code gives each lane's delay. The sequencer points FSP_WR at the operating
slot before training, so these MRWs take effect at once, and the chosen code
is written last.

A step fails when a lane has no fine window of MIN_WIDTH taps, for leveling
when a lane has no run, and for the baseline when its fourth run in a row is
stopped late (section 15.5), which is logged on lane 0. The rank's whole
training then runs once more, and a second failure fails the rank with the
step and the lane logged.

The trainer leaves the command slot to any refresh or ZQ command that is
waiting (section 16.11). MRR is held for the whole of DQ training, because
its data would return through a read path set to a sweep point. The refresh
engine therefore runs at the quarter rate with derating from the start of DQ
training of a set point until its first MR4 read after training.

Oscillator and drift tracking
-----------------------------

A measurement of rank ``r`` is OSC_START, a wait of the set point's RUN
cycles, OSC_STOP, then MRR of OSC_LO and OSC_HI. The count falls as the
device's DQS-to-DQ delay grows. The baseline count of each rank is measured
at the end of its training and stored with the set point's results.

The run that the device measures must be the programmed one, because the
baseline was measured with traffic stopped. A run lasts RUN cycles, or four
cycles or tMRW when either is longer, because OSC_START and OSC_STOP are
spaced as MRWs by tMRW (tMRD does not apply between them). tMRW is taken at
each timing load, as the timing engine takes it, so a write of TIM3 while
the set point runs changes neither until the next load. The length is fixed
when OSC_START is accepted, and the baseline and the tracking of a set point
use the same rule. The tracker's commands go ahead of the scheduler's, and
OSC_STOP is presented so that it is accepted exactly
one run after the accept of OSC_START. An OSC_STOP that is accepted later
ends the measurement. This happens when a sequencer or urgent refresh
command takes its slot, or when a refresh MRR, ZQLATCH or REFAB of the rank
holds back its permit. The late count is never read and the rank is measured
again at once. After four late runs of a rank in a row, the rank keeps its
correction and counts as measured, and it is next measured when its next
interval falls due. DRIFT_STATUS then keeps the last count that was read.
A baseline is retried the same way and counts its late runs from its own
request, and the fourth fails the step (section 15.4).

The trainer asks for the baseline after refresh has been pulled in, as it
does before leveling, and asks again after a new pull-in when its run falls.
Every rank in use is then at a debt of -8 or below, and two intervals cover
the cycles from the pull-in to the accept of OSC_START. No urgent refresh
therefore falls due before the stop when RUN is shorter than URGENT + 6
per-bank intervals at the quarter rate of DQ training. At SP3 of the test
configuration this is 324 cycles (54 intervals of 6 cycles) against the
reset RUN of 256. A longer RUN can end inside an all-bank burst on every
repeat, so the step fails at its fourth late run.

While traffic runs, each rank in use is measured every INTERVAL cycles of
the running set point. The runs of both ranks overlap. Rank 1 is started
after rank 0, a few cycles later when no other command is in the way, and
each run is stopped RUN cycles after its own start. The counts are then read
in rank order, and rank 1 is read once the update window of rank 0 has
closed. The correction is

``corr = clamp((count - baseline) * TPC >>> 4, -128, 127)``

with TPC the set point's signed taps-per-count register in steps of 1/16 tap
(the shift is arithmetic and rounds toward minus infinity). The write DQ
delay of both lanes of the rank becomes the trained delay plus ``corr``,
clamped to 0 to 63. The correction is recomputed from the baseline at every
measurement, so no error accumulates. When ``|corr|`` reaches LIMIT, the
drift interrupt is raised and the set point's results are marked stale, so
the next switch into it retrains.

A changed write DQ delay reaches the lane port in an update window. No WR or
WR_FIFO is accepted to the rank from the request of the window until the
last write burst to the rank has left the PHY, the delay outputs then
change, and WRs resume in the next cycle. The scheduler picks no WR of a
held rank, so the rank's ACT, PRE and RD commands go on during the hold.
A window holds its rank for at most WL + 6 cycles from its request.

At the end of every switch, WRs to each rank are held (ACT, RD and every other
command run) until one measurement at the new set point has set its
correction. A correction at or past LIMIT then marks the set point stale and
it is retrained before its WRs resume (section 15.6). A rank whose first four
runs at the new set point are all stopped late is released with a correction
of zero, so the hold never lasts longer than four runs of each rank and their
reads. The hold of a rank ends with the reads of its first run stopped on
time, or at its fourth late run. It has no bound in cycles, because neither a
late stop nor an MRR response has one. A measurement in progress when the sequencer quiesces the channel is
dropped and its count is never used.

From the cycle in which a correction at LIMIT pulses ``drift_limit`` on
either channel, no WR is accepted on either channel (ACT, RD and every other
command run) until the next
timing load or until software clears the set point's STALE bit. The load is
the end of the retraining that the limit starts after a switch, of a
retraining that software requests with DQT_CTRL.RETRAIN, or of a switch.
Software should answer the drift interrupt with one of these, because the
writes stay queued until then.

A limit marks the running set point stale, the one named by STATUS.CUR_SP,
whatever the sequencer is doing. Periodic measurements are dropped when
traffic stops, so during a switch a limit can come only before its clock
change, in the wait before step 1, the slot write or the paydown. The old set
point is then marked stale, the switch goes on and its timing load ends the WR
hold, and the old set point is retrained when a later switch enters it.
Between the sessions of a CA training the old set point runs traffic, and the
WR hold of a limit there ends at the load of the next session or of the switch
that follows, if there is one. During a retraining a limit can come only in
the paydown ahead of it. The set point is marked stale, and a retraining that
passes clears STALE again with its results. A switch that aborts before FSP-OP
makes no timing load, so a WR hold raised in it lasts until software clears
STALE or a later load.

A limit starts a retraining only while DQT_EN is set and only in the watch
that follows every outcome of DONE or ABORTED in FSW_STATUS, of a switch or of
a CA training. The watch lasts until every rank in use has been measured on
both channels since the last timing load, and it ends when a switch or a
retraining is accepted. A request for the running set point, which completes
at once, neither opens nor ends a watch. The retraining starts once the
sequencer is idle, so after the outcome of the switch, or after a CA training
that CAT_CTRL started in the watch. FSW_BUSY is low and DQT_BUSY high while it
runs. A limit outside the watch starts no retraining, so neither does a limit
during a later switch or during a retraining. A switch request that the
sequencer takes in the cycle in which such a retraining would start goes
first, and the retraining is dropped, because the switch leaves the stale set
point.

Clearing DRIFT_EN stops tracking from the cycle after the write. No new
measurement starts, no late run is repeated, the interval count stops where
it is, and the WR hold after a timing load is released at once, also for a
switch that waits for it before step 1. A measurement that has begun runs to
its end, including one whose OSC_START still waits for its slot, so its
correction can still open an update window and reach LIMIT. The write DQ
delays keep their last correction until the next timing load, which loads the
trained delays. The WR hold after a timing load applies only when DRIFT_EN
was set at that load, and the hold of a drift limit does not depend on
DRIFT_EN. The oscillator baseline of a DQ training is measured whatever
DRIFT_EN holds.

The DRIFT registers may be written while tracking runs. A measurement keeps
the run that it started with, and a new RUN applies from the next
OSC_START. TPC, LIMIT, the baseline and the trained delays are read when a
correction is computed, and a new DRIFT_INTERVAL applies when the interval
count next starts, at a timing load or when the current interval ends.

Sequencing
----------

A switch to a set point whose DQ results are not valid, or are stale, runs
CA training first where needed (section 8), then the switch of section 7 to
the end of step 5, and then DQ training of T on both channels before
traffic resumes, so it is a training switch and is not counted in the
blackout target. If DQ training of T fails twice on any rank, T is marked
unusable and the sequencer returns to the old set point by the abort path
that follows an FSP-OP write, with the training-failure and abort
interrupts.

Refresh and ZQ calibration run during DQ training. When a training ends,
refresh is paid down and quiesced as in step 2 of a switch before the timing
load that ends the training or, after a failed training of a switch target,
before the abort path starts. Every rank in use is first pulled in to a debt
of -8 or below, then new refreshes, MR4 reads and ZQ calibrations are held
off and the sequencer waits until none is in progress and every spacing rule
of both channels has run out. A ZQLATCH just before the end of the wait
therefore still has its tZQLAT before the load. After a failed retraining
VREF(DQ) is written back before the paydown, with refresh running beside the
writes. The paydown matters most in all-bank mode, where a rank under
training is refreshed only from URGENT on and would otherwise enter the
return through the recovery set point with only POSTPONE less URGENT
intervals left. Neither wait has a time-out. With traffic stopped and the
trainer done, the pull-in ends within the bound of section 5.3, and with new
commands held off the quiet wait ends within the longest of tRFCab, tZQCAL
with tZQLAT, an MRR response and the longest other rule.

At initialization with DQT_EN set, the boot set point is DQ-trained before
traffic is enabled. A second failure ends initialization with INIT_FAIL in
STATUS and the training-failure interrupt, and traffic stays off until
software writes INIT_START again.

A write of DQT_CTRL.RETRAIN retrains the running set point with traffic
stopped. Its results and VREF(DQ) codes are saved first. If the retraining
fails twice, the saved values are restored and VREF(DQ) is written back, the
set point stays usable and is marked stale, and the training-failure
interrupt is raised.

Traffic stops for a retraining as for a switch (steps 2 and 3 of section 7),
and the clock is not changed. A RETRAIN write while DQT_EN is clear, before
INIT_DONE, or while a switch, a CA training or a DQ training runs, is refused
as a switch request is, with FSW_STATUS.REFUSED and the FSW_REFUSED
interrupt. A refused RETRAIN starts no training and changes neither
DQT_STATUS nor the result registers. A write that sets DQT_EN and RETRAIN
together starts the retraining, and one that clears DQT_EN and sets RETRAIN
is refused. The result registers are written only when every rank in use has
passed on both channels, so a failed training leaves them as they were.
Switch outcomes (FSW_DONE and the FSW_STATUS fields) are not changed by the
training of the boot set point or by a retraining.

A switch request (FSW_CTRL.REQ) while DQT_BUSY is high is refused as in
section 7.2, also one for the running set point, and the retraining goes on
unchanged. A request that reaches the sequencer after DQT_BUSY has fallen is
taken as usual. Every APB write takes at least two cycles, so a switch request
and a RETRAIN write never reach the sequencer in the same cycle.

DQT_EN is read once for each training, when it is decided: at INIT_START for
the boot set point, at the accept of a switch for its target, and at the
RETRAIN write or the drift limit for a retraining. Clearing DQT_EN later does
not stop that training. It runs to its end and records its outcome as with
DQT_EN set, in the result registers, DQT_STATUS, DQT_FAIL_LOG and the
interrupts, and the lane ports take its results at the timing load that ends
it. Setting DQT_EN after a switch has been accepted does not make that
switch train.

Registers
---------

The DQ training and tracking registers are listed in the following table,
with the access types of section 11. STATUS gains [10] DQT_BUSY and
[11] INIT_FAIL, and IRQ_STATUS and IRQ_ENABLE gain [14] DRIFT and
[15] DQT_FAIL. DQT_BUSY is high while any DQ training runs, and for a
retraining from the cycle after the RETRAIN write until the retraining has
ended, including the stop of traffic ahead of it. A refused RETRAIN shows
DQT_BUSY in the cycle after its write only. A CTRL.INIT_START while DQT_BUSY
is high is refused. Every field of DQT_CFG0 to DQT_CFG3 must hold still for the
whole of a training.

.. table:: DQ training and tracking registers

   ======  ==============  ====  ===========  ====================================
   Offset  Name            Type  Reset         Fields
   ======  ==============  ====  ===========  ====================================
   0x240   DQT_CTRL        RW    0             [0] RETRAIN (W1S, refused
                                               while DQT_EN is clear),
                                               [1] DQT_EN, [2] DRIFT_EN
   0x244   DQT_CFG0        RW    0x1010_0442   [3:0] LEV_SAMPLES, [7:4] LEV_RUN,
                                               [15:8] LEV_SETTLE,
                                               [23:16] DELAY_SETTLE,
                                               [31:24] VREF_SETTLE, cycles
   0x248   DQT_CFG1        RW    0x0C44_7F00   [6:0] RD_VREF_MIN,
                                               [14:8] RD_VREF_MAX,
                                               [19:16] RD_VREF_STEP,
                                               [23:20] TAP_STEP,
                                               [29:24] MIN_WIDTH
   0x24C   DQT_CFG2        RW    0x0014_7F00   [6:0] WR_VREF_MIN,
                                               [14:8] WR_VREF_MAX,
                                               [19:16] WR_VREF_STEP,
                                               [23:20] PATTERNS
   0x250   DQT_CFG3        RW    0x0000_005A   [7:0] RD_PAT_A, [15:8] RD_PAT_B
   0x254   DQT_STATUS      RW    0             [3:0] VALID per set point,
                                               [7:4] STALE per set point
   0x258   DQT_FAIL_LOG    RO    0             [0] VALID, [2:1] set point,
                                               [3] channel, [4] rank,
                                               [6:5] step (0 baseline,
                                               1 leveling, 2 read eye, 3 write
                                               eye), [7] lane, [8] retry
   0x260   DRIFT_INTERVAL  RW    0x0000_8000   [23:0] measurement interval,
           (+0x10 per SP)                      cycles of the set point
   0x264   DRIFT_RUN       RW    0x00FF_0100   [15:0] RUN, oscillator run
           (+0x10 per SP)                      cycles, [23:16] TPC, signed
                                               taps per count in 1/16 tap.
                                               TPC resets to -1 because the
                                               nominal oscillator counts
                                               (64 - d) / 16 per cycle at a
                                               DQS-to-DQ delay of d taps, so
                                               a run of the reset RUN (256)
                                               loses 16 counts per tap
   0x268   DRIFT_LIMIT     RW    0x0000_0008   [6:0] LIMIT, taps
           (+0x10 per SP)
   0x2A0   DRIFT_STATUS    RO    0             [15:0] last count,
           (+4 per 2c+r)                       [23:16] correction, signed
   0x400   DQ_WL           RW    0             [5:0] lane 0, [13:8] lane 1
           (+0x10 per                          leveling DQS delay
           4sp+2c+r)
   0x404   DQ_WR           RW    0             [5:0] lane 0, [13:8] lane 1
                                               write DQ delay
   0x408   DQ_RD           RW    0             [5:0] lane 0, [13:8] lane 1
                                               read DQ delay, [22:16] lane 0,
                                               [30:24] lane 1 read VREF
   0x40C   DQ_VREF         RW    0             [6:0] VREF(DQ) code,
                                               [31:16] oscillator baseline
   ======  ==============  ====  ===========  ====================================

A successful training writes the result registers of its set point, sets its
VALID bit and clears its STALE bit. Software may write results and set VALID
itself. While VALID of a set point is set, its trained VREF(DQ) code replaces
the MR_RANKn VREF_DQ field in every slot write of that set point. The drift
interrupt and STALE come from the tracker at LIMIT. A DQ failure sets
DQT_FAIL_LOG and raises DQT_FAIL, the first attempt of a rank as well as its
repeat.

Unit interfaces
===============

This section fixes the signals between the units inside ``pdm_top``. Every
unit is clocked by ``clk`` and reset by the synchronized active-low
``rst_n``. Banks are numbered ``{rank, bank}`` from 0 to 15. A cycle in which
``pdm_dfi`` selects a command is its accept cycle. The command reaches the
PHY port one cycle later, so spacing in accept cycles equals spacing on the
PHY port.

Units
-----

The units and their instances are listed in the following table.

.. table:: Units

   =================  =========  ==================================================
   Module             Instances  Role
   =================  =========  ==================================================
   pdm_top            1          top level
   pdm_port           4          AXI4 slave, line split, reorder buffer, B order
   pdm_arb            2          QoS arbitration of eight line sources and the
                                 scrub of one channel
   pdm_scrub          2          ECC scrub walk of one channel
   pdm_chan           2          channel: scheduler, timing, refresh, command issue
   pdm_sched          2          32-entry reordering scheduler
   pdm_timing         2          bank state and timing ready vectors
   pdm_refresh        2          refresh rate, per-bank and all-bank refresh,
                                 command pick
   pdm_refresh_rank   4          refresh tick, debt and bank plan of one rank
   pdm_refresh_maint  2          MR4 polling and ZQ calibration
   pdm_dfi            2          command issue, write data, read return
   pdm_dfi_lane       2          lane delay ports, update window, write holds
   pdm_catrain        2          CA training sweep of one channel
   pdm_train_sweep    6          window, centre and code choice of a sweep, one
                                 per CA trainer and one per DQ lane
   pdm_dqtrain        2          DQ leveling and eye training of one channel
   pdm_dqtrain_data   2          line check of the DQ trainer's reads
   pdm_dqdrift        2          DQS oscillator drift tracker of one channel
   pdm_fsw            1          initialization and set-point sequencer
   pdm_regs           1          APB decode, status and read data
   pdm_regs_global    1          global registers and start strobes
   pdm_regs_dq        1          DQ training, drift and lane result registers
   pdm_regs_sp        1          set-point blocks and training results
   pdm_regs_log       1          error, scrub, training and refresh logs
   pdm_regs_irq       1          interrupt status and enable
   pdm_ram_1r1w       several    RAM wrapper
   pdm_fifo           several    FIFO wrapper
   pdm_rst_sync       1          reset synchronizer
   =================  =========  ==================================================

Port to arbiter
---------------

Each port has one read and one write line interface per channel. The
signals for channel ``c`` are listed below. A request transfers when valid and
ready are both high. ``port_wrC_data`` and ``port_wrC_strb`` carry beat 0 of
the line together with the request. After a transfer in cycle ``g`` the port
drives beats 1, 2 and 3 in cycles ``g+1``, ``g+2`` and ``g+3`` without a
further handshake, and the arbiter grants no other write on that channel in
those cycles. The arbiter never grants a write whose line is all-zero strobes,
because the port drops such lines itself.

.. table:: Port line requests for channel c

   ===================  =====  =====  =============================================
   Signal               Dir    Width  Meaning
   ===================  =====  =====  =============================================
   port_rdC_valid       out    1      read line request
   arb_rdC_ready        in     1      granted
   port_rdC_rank        out    1      rank
   port_rdC_bank        out    3      bank, after BANK_XOR
   port_rdC_row         out    16     row, zero above ROW_BITS
   port_rdC_col         out    5      line within the row
   port_rdC_qos         out    4      AxQOS
   port_rdC_slot        out    4      reorder-buffer slot of this channel's bank
   port_wrC_valid       out    1      write line request
   arb_wrC_ready        in     1      granted
   port_wrC_partial     out    1      some strobe of the line is clear
   port_wrC_rank        out    1      as above
   port_wrC_bank        out    3
   port_wrC_row         out    16
   port_wrC_col         out    5
   port_wrC_qos         out    4
   port_wrC_data        out    128    beat 0 with the request, then beats 1 to 3
   port_wrC_strb        out    16     strobes of that beat
   ===================  =====  =====  =============================================

``pdm_arb`` takes the four ports' signals of its channel as packed vectors,
port ``p`` in bits ``[p*W +: W]``, named ``port_rd_valid``, ``port_rd_rank``
and so on, and returns ``arb_rd_ready[3:0]`` and ``arb_wr_ready[3:0]``. A
grant is combinational from registered arbiter state and the request valids.

Arbiter to channel
------------------

The arbiter registers each grant. A line granted in cycle ``g`` is presented
to the channel in cycle ``g+1``, with beat 0 of a write, and beats 1 to 3
follow in ``g+2`` to ``g+4``.

.. table:: Arbiter to channel

   ===================  =====  =====  =============================================
   Signal               Dir    Width  Meaning
   ===================  =====  =====  =============================================
   arb_req_valid        out    1      line admitted in this cycle
   arb_req_kind         out    3      READ, WRITE, RMW or SCRUB entry kind
   arb_req_port         out    2      source port
   arb_req_slot         out    4      reorder slot of a read
   arb_req_qos          out    4      AxQOS raised to the port minimum
   arb_req_rank         out    1
   arb_req_bank         out    3
   arb_req_row          out    16
   arb_req_col          out    5
   arb_beat_valid       out    1      write data beat
   arb_beat_index       out    2      beat number within the line
   arb_beat_data        out    128
   arb_beat_strb        out    16
   sched_ready_rd       in     1      a READ granted now will be admitted
   sched_ready_wr       in     1      a WRITE granted now will be admitted
   sched_ready_rmw      in     1      an RMW granted now will be admitted
   sched_ready_scrub    in     1      a SCRUB granted now will be admitted
   ===================  =====  =====  =============================================

``sched_ready_*`` is registered in the scheduler. When it is high in cycle
``g``, a line of that kind granted in ``g`` is admitted in ``g+1``, whatever
was granted in earlier cycles. The arbiter grants a line only while the ready
of its kind is high, and at most one line per cycle.

Channel to ports
----------------

Read data returns to the ports on one broadcast bus per channel. Every port
takes the beats whose port field matches its own index and writes them into
its reorder-buffer bank for that channel. The bus is never stalled.

.. table:: Channel read return

   ===================  =====  =====  =============================================
   Signal               Dir    Width  Meaning
   ===================  =====  =====  =============================================
   chan_ret_valid       out    1      read data beat
   chan_ret_port        out    2      destination port
   chan_ret_slot        out    4      destination slot
   chan_ret_beat        out    2      beat number within the line
   chan_ret_data        out    128
   chan_ret_err         out    1      uncorrectable error, SLVERR for the line
   ===================  =====  =====  =============================================

Inside the channel
------------------

``pdm_sched`` admits lines, tracks hazards and picks one command per cycle.
Its admission side is the arbiter interface above, plus
``sched_adm_valid`` and ``sched_adm_entry[4:0]``, which give the entry (and
so the data-RAM slot) taken by the line admitted in this cycle. Write beats
are stored at ``{entry, beat}``.

A scrub arrives on ``arb_req_*`` with ``arb_req_kind`` = SCRUB and no beats.
It takes a channel-pool entry (24 to 31) and one merge line, and it counts as
a write for the hazard compare. ``sched_ready_scrub`` is its credit, and it
follows the rule of the host credits: when it is high in cycle ``g``, a scrub
granted in ``g`` is admitted in ``g+1``. It is registered and high only while
ECC is on, ``ecc_room`` is high, no SCRUB entry is valid or can still arrive,
and the channel pool and merge lines after the admissions and frees of the
cycle hold the scrub's need (three entries and two merge lines) and the
largest need of a host line (two entries and two merge lines) on top of the
need of the line that may still arrive. The host credits in turn count a scrub
that may still arrive by the scrub's need. The credit is low in the cycle after it was high, so at
most one scrub is ever queued. While ``arb_scrub_aged`` is high with ECC on,
``sched_ready_rd``, ``sched_ready_wr`` and ``sched_ready_rmw`` are low in the
next cycle. A line granted against a host credit shown high is still
admitted, and the host credits never admit more than the pools hold.

A scrub issues a RD into its merge line. When the merge report carries
``dfi_merge_fixed`` it then issues a WR and is freed at its
``dfi_wr_done_valid``. Otherwise the merge report is its final event, and
its entry and merge line are freed and its blocker bits cleared in that cycle.
A scrub entry keeps ``chan_idle`` low from its admission to its free.

Command sources present registered commands to ``pdm_dfi``. The sequencer
(``seq_cmd_*``) has the highest priority and is always accepted. Then comes
refresh with ``ref_cmd_urgent`` set, then the drift tracker
(``drift_cmd_*``), then the scheduler (``sched_cmd_*``), then refresh and
maintenance without it. A source that is not accepted keeps
its command and may change it, except that the scheduler keeps its head's
command until it is accepted or masked by an accepted command. ``dfi_acc_*`` gives the accepted command of the
cycle, combinationally, to every unit.

.. table:: Command source signals (prefix seq, ref or sched)

   ==================  =====  ===============================================
   Signal              Width  Meaning
   ==================  =====  ===============================================
   X_cmd_valid         1      command presented
   X_cmd               4      command name
   X_cmd_rank          1
   X_cmd_bank          3
   X_cmd_row           16
   X_cmd_col           5
   X_cmd_mrf           4
   X_cmd_mrv           8
   dfi_X_accept        1      accepted in this cycle
   ==================  =====  ===============================================

The scheduler adds ``sched_cmd_entry[4:0]``, ``sched_cmd_kind[2:0]``,
``sched_cmd_port[1:0]``, ``sched_cmd_slot[3:0]`` and ``sched_cmd_merge[2:0]``,
which ``pdm_dfi`` uses to read write data and to record each RD's
destination. Refresh adds ``ref_cmd_urgent``. The scheduler also tells the
refresh engine about its head on the signals listed in the following table.

.. table:: Scheduler head signals

   ==================  =====  ===============================================
   Signal              Width  Meaning
   ==================  =====  ===============================================
   sched_head_valid    1      an urgent entry can issue, registered, one
                              cycle after the pick stage sees it
   sched_head_rank     1      rank of the oldest such entry, registered with
                              ``sched_head_valid``
   ==================  =====  ===============================================

``pdm_timing`` keeps bank state and down-counters for every rule of section
5. Its outputs are registered. A ready bit seen in cycle ``c`` accounts for
every command accepted up to cycle ``c-2`` and is set when that command,
accepted in cycle ``c+2``, meets every rule against those commands. A source
that acts on it masks its own candidates against the commands accepted in
cycles ``c-1`` to ``c+1``. The masks follow the rules that join the two
commands, as listed in the following table.

.. table:: Accept masks

   ==============================  ============================================
   Accepted command                Candidates it masks
   ==============================  ============================================
   any command to a bank           every command to that bank, and PREA and
                                   REFAB of its rank
   ACT or REFPB                    ACT and REFPB of the same rank
   REFAB, PREA, MRW, MRR, ZQ, CBT  every command of the same rank
   RD, WR or MRR                   RD, WR and MRR of either rank
   ==============================  ============================================

A rule is derated when ``ref_derate`` is high in the accept cycle of the
earlier command. After an MR4 response on ``phyN_mrr_valid`` in cycle ``v``,
``ref_derate`` shows the derating of the channel's new worse rate from cycle
``v+3``, whether it rises or falls. A rule whose earlier command is on the PHY
port in cycle ``v+4`` or later therefore follows the new derating, and one
whose earlier command is sent before then follows the old. No command is
accepted in the cycle after ``fsw_tim_load``.

MPC commands are timed by their operation on ``dfi_acc_mrf``, which
``pdm_dfi`` gives with the other ``dfi_acc_*`` fields. The MPC permits serve
the rank named by ``fsw_dqt_rank`` in the cycle before.

At ``fsw_tim_load`` the timing engine clears every spacing counter. A command
accepted after the load is timed only against commands after it, and the
ready vectors of the next cycle show bank state alone. A load therefore comes
with no command accepted in its cycle or the next, every ZQ calibration
latched and no rule still running. ``tim_spacing_busy`` is low in cycle ``c``
only when every rule of the commands accepted up to ``c-1`` ends by ``c+1``.
The sequencer waits for it to be low on both channels at the end of a DQ
training and before the load of the recovery clock after an abort. The tFC
wait covers every rule at the load of a switch or of a CA training session,
and the load of an initialization comes with its DRAM reset, which ends every
rule.

.. table:: Timing ready vectors

   ===================  =====  ======================================================
   Signal               Width  Meaning
   ===================  =====  ======================================================
   tim_act_ready        16     ACT legal to the bank
   tim_pre_ready        16     PRE legal to the bank
   tim_rd_ready         16     RD legal to the open row of the bank
   tim_wr_ready         16     WR legal to the open row of the bank
   tim_refpb_ready      16     REFPB legal to the bank (closed)
   tim_refab_ready      2      rank closed, tRPab, tRFCab and rank rules
                                      met (per-bank tRPpb and tRFCpb are in
                                      tim_refpb_ready)
   tim_ref_busy         1      a REFPB or REFAB accepted before this
                                      cycle still holds a command accepted
                                      two cycles later by tRFCpb or tRFCab
   tim_spacing_busy     1      a spacing counter ran two cycles before, or
                               a command was accepted in one of the last
                               two cycles
   tim_prea_ready       2      PREA legal to the rank
   tim_mr_ready         2      MRW, ZQSTART and ZQLATCH legal to the rank
   tim_osc_ready        2      OSC_START and OSC_STOP legal to the rank
                               (tMRW after an MRW or MPC oscillator
                               command, without tMRD)
   tim_mrr_ready        2      MRR legal to the rank
   tim_mpc_rd_ready     1      RDDQ_CAL and RD_FIFO legal to rank
                               ``fsw_dqt_rank`` (rank closed)
   tim_mpc_wr_ready     1      WR_FIFO legal to rank ``fsw_dqt_rank``
                               (rank closed)
   tim_bank_open        16     bank open, accounting for accepts up to ``c-1``
   tim_bank_row         256    open row of bank ``b`` in bits ``[16*b +: 16]``
   ===================  =====  ======================================================

``pdm_refresh`` drives ``ref_block[15:0]``. A bank whose bit is set receives no
ACT from the scheduler and is precharged by it when open and when no accepted
column command to it is still due. It drives ``ref_derate`` to the timing
engine. It takes ``sched_bank_busy[15:0]`` (a queued entry targets the bank)
to prefer idle banks, and ``sched_head_valid`` and ``sched_head_rank`` to
yield to the scheduler's head as the Refresh section describes.
``ref_urgent[1:0]`` is high for a rank that is refreshed,
not held off by the sequencer, and whose debt is above zero and at or above
the URGENT value of the cycle before. It is a gate of flop outputs. It stops the scheduler's ACTs to the rank and its RD and WR to the
rank's held banks, as the Refresh section describes. ``pdm_dfi`` drives
``dfi_wr_hold[1:0]``, which stops the scheduler's WRs to a rank during the
write holds of section 15.5.

The refresh debt is passed to the register block on the signals listed in the
following table.

.. table:: Refresh debt

   ===================  =====  ======================================================
   Signal               Width  Meaning
   ===================  =====  ======================================================
   ref_debt             16     debt of rank ``r`` in ``[8r +: 8]``, in per-bank
                               refreshes, two's complement, registered, so it shows
                               the debt of the cycle before. Debts above 127 read
                               127. Output of ``pdm_refresh``.
   chan_ref_debt        16     ``ref_debt`` of the channel, last output of
                               ``pdm_chan``
   ===================  =====  ======================================================

``pdm_dfi`` returns ``dfi_wr_done_valid`` and ``dfi_wr_done_entry[4:0]`` when
the last beat of a WR has been read from the data RAM, WL + 3 cycles after the
WR's accept, and ``dfi_merge_valid`` with ``dfi_merge_line[2:0]`` when the four
beats read by an RMW or a scrub are in its merge line. ``dfi_merge_fixed`` is
high with a merge report whose line had at least one corrected word. The
scheduler reads it only for scrubs. The scheduler in turn raises
``sched_scrub_done`` in the cycle in which it frees a scrub entry, with
``sched_scrub_fixed`` high when the scrub was freed at the write done of its
WR and low when it was freed at its merge report. ``pdm_dfi`` answers with
the scrub report and, for a scrub without a WR, the unpin of the cache line
it kept from the scrub's RD. It passes MRR responses to refresh as
``dfi_mrr_valid`` and ``dfi_mrr_value[7:0]``. Refresh adds
``ref_cmd_mrv[7:0]``, the value of an MRW it presents. ``pdm_dfi`` drives
``dfi_data_busy`` while an accepted WR has a beat to send or an accepted RD or
MRR has data, a response, a return or a merge outstanding.

ECC unit
--------

``pdm_ecc`` (one per channel) holds the ECC line cache. It looks up every
line in its admission cycle, the cycle in which ``arb_req_valid`` is high,
and tells the scheduler in the same cycle what the line needs. Its outputs in
that cycle depend only on the ``arb_req_*`` signals and on its own registered
state. With ECC off, ``ecc_adm_use``, ``ecc_adm_fill``, ``ecc_adm_wait`` and
``ecc_adm_wb`` are low and the channel behaves as without ECC.

The 32 scheduler entries fall into two pools. Host lines take entries 0 to
23. ECC fills, ECC write-backs and scrubs take entries 24 to 31, so host
traffic can never take the entries that its own lines wait on. In one cycle
the scheduler admits up to three entries: an ECC write-back (oldest), an ECC
fill, and the host line (youngest). A write-back may also be admitted alone,
which is how the cache is flushed when ECC is turned off. The admission
signals are listed in the following table.

.. table:: ECC admission (admission cycle)

   ======================  =====  =====  ===========================================
   Signal                  Dir    Width  Meaning
   ======================  =====  =====  ===========================================
   ecc_on                  in     1      ECC in force (STATUS.ECC_ON)
   ecc_adm_use             out    1      the line uses ECC (a data kind or a scrub
                                         with ECC on)
   ecc_adm_line            out    6      cache line the line pins, hit or victim
   ecc_adm_fill            out    1      admit a fill of that cache line
   ecc_adm_fill_rank       out    1      ECC line address of the fill
   ecc_adm_fill_bank       out    3
   ecc_adm_fill_row        out    16
   ecc_adm_fill_col        out    5
   ecc_adm_wait            out    1      the line waits on the cache line's
                                         pending fill
   ecc_adm_wait_entry      out    5      entry of that fill
   ecc_adm_wb              out    1      admit a write-back of the victim
   ecc_adm_wb_full         out    1      every sector of the victim is valid
   ecc_adm_wb_rank         out    1      ECC line address of the victim
   ecc_adm_wb_bank         out    3
   ecc_adm_wb_row          out    16
   ecc_adm_wb_col          out    5
   sched_adm_fill_entry    in     5      entry the fill takes
   sched_adm_wb_entry      in     5      entry the write-back takes
   sched_adm_wb_merge      in     3      merge line the write-back takes
   sched_ready_ecc         in     1      a write-back alone, presented in the next
                                         cycle, will be admitted
   ecc_room                out    1      registered, high when a line admitted in
                                         the next cycle or the one after finds a
                                         victim and a free copy slot
   ======================  =====  =====  ===========================================

A scrub is looked up exactly like a read-modify-write. It pins its ECC line,
needs a fill when its sector is invalid, waits on a pending fill, and may
evict a victim.

``sched_adm_fill_entry``, ``sched_adm_wb_entry`` and ``sched_adm_wb_merge``
are registered in the scheduler and never depend on the ``ecc_adm_*`` signals
of the same cycle. They are two different channel entries whenever the
scheduler's ready signals allow an admission. A line admitted with
``ecc_adm_fill`` records the fill as a blocker, and so does a line admitted
with ``ecc_adm_wait``. Both blockers are in addition to the same-address
hazards. The fill is a read and the write-back a write of its ECC line
address for the hazard compare, so a fill waits for an older write-back of
the same ECC line.

With ECC on, ``sched_ready_rd``, ``sched_ready_wr`` and ``sched_ready_rmw``
are the scheduler's registered credits ANDed with ``ecc_room`` of the same
cycle. ``ecc_room`` is already computed for the next two cycles, so it must
not be registered again. The registered credits are high only when the
channel pool and merge lines, after the admissions and frees of the cycle, can
take the needs of two more lines, because one line granted in the last cycle
of a high ready may still arrive. A read can need a fill and a write-back with
its merge line (two entries and one merge line), a full write only the
write-back (one entry and one merge line), and an RMW both and its own merge
line (two entries and two merge lines). The line that may still arrive counts
with the largest need among the credits shown in that cycle, and the line
that a credit admits counts with the need of its own kind. ``sched_ready_ecc``
keeps the reserve of two lines of the largest need (four entries and four
merge lines). While ``ecc_on`` is low the scheduler ignores every
``ecc_adm_*`` input and ``sched_ready_ecc`` is low.

The fill takes the lowest free channel entry and the write-back the highest.
The RMW line takes the lowest free merge line and the write-back the highest.
A fill or write-back takes the QoS of the line admitted with it, and zero when
it is admitted alone. An ``ecc_adm_wait_entry`` that no longer holds a fill is
ignored, because that fill has completed. ``sched_cmd_ecc`` is set only for
host lines admitted with ``ecc_adm_use``. It is low for fills and write-backs,
which the DFI unit tells apart by ``sched_cmd_kind``. ``sched_cmd_eline``
carries the ``ecc_adm_line`` of the admission for every kind.

A fill's entry stays allocated after its RD issues. When the fill's last
beat has been written into the cache, ``pdm_ecc`` raises
``ecc_fill_done_valid``, and the scheduler then clears that entry's bit in
every blocker vector and frees the entry in the same cycle, so a reused index
can never carry a stale fill's clear. A write-back entry takes no command until
``ecc_copy_done_valid`` names it. It then issues WR when it was admitted with
``ecc_adm_wb_full``, and otherwise RD, merge and WR like a read-modify-write.
The completion signals are listed in the following table.

.. table:: ECC completions

   ======================  =====  =====  ===========================================
   Signal                  Dir    Width  Meaning
   ======================  =====  =====  ===========================================
   ecc_fill_done_valid     out    1      fill data is in the cache
   ecc_fill_done_entry     out    5      entry of the fill
   ecc_copy_done_valid     out    1      write-back data is in its merge line
   ecc_copy_done_entry     out    5      entry of the write-back
   ecc_col_hold            out    1      registered, no RD of an entry that uses
                                         ECC may be accepted while high
   ecc_copy_lines          out    64     registered, cache lines of the copy in
                                         progress and of the waiting copy, no WR of
                                         an entry that uses ECC and whose cache
                                         line is set may be accepted
   ecc_idle                out    1      no fill, copy or sector write in progress
   ======================  =====  =====  ===========================================

A victim is copied into its write-back's merge line in four cycles, two
sectors a cycle from the two cache banks. The copy starts in the cycle after
its admission, or after the copy ahead of it when one is still in progress,
which then leaves it waiting. A write-back admitted in cycle ``t`` with no copy
running reads the banks in ``t+1`` to ``t+4``, gives copy beats 0 to 3 in
``t+2`` to ``t+5`` and raises ``ecc_copy_done_valid`` in ``t+6``.
``ecc_col_hold`` is high in every cycle of a copy, because the copy uses the
cache read ports, and the scheduler withdraws a presented RD of an entry that
uses ECC while the hold is high. A sector write uses only the write ports, but
it must not overwrite a sector of a line before that line is copied.
``ecc_copy_lines`` therefore holds the cache line of the copy in progress and
of the waiting copy, and the scheduler withdraws a presented WR of an entry
that uses ECC, and the RD of a fill, while the bit of its ``sched_cmd_eline``
is set, so neither a sector write nor a fill's data reaches a line before its
old contents are copied. A write-back offers no command at all, ACT and PRE
included, until ``ecc_copy_done_valid`` names it. A flush write-back is
admitted only with no host request, no waiting copy, and ``sched_ready_ecc``
high in the previous cycle. Fill beats arrive in beat order, and
``ecc_fill_done_valid`` follows beat 3 by one cycle.

Every scheduler command carries ``sched_cmd_ecc`` (the entry uses ECC) and
``sched_cmd_eline[5:0]`` (its cache line, also set for fills), and
``sched_cmd_row`` holds the entry's row for every command. ``pdm_dfi`` drives
the cache ports listed in the following table.

.. table:: Cache ports driven by the DFI unit

   ======================  =====  =====  ===========================================
   Signal                  Dir    Width  Meaning
   ======================  =====  =====  ===========================================
   dfi_ecc_rd_valid        in     1      accept cycle of a RD that uses ECC
   dfi_ecc_rd_line         in     6      its cache line
   dfi_ecc_rd_sector       in     3      its sector (column bits 2:0)
   dfi_ecc_rd_unpin        in     1      the RD is the entry's last use (a read)
   dfi_ecc_unpin_valid     in     1      a scrub ended without a WR: unpin the line,
                                         one cycle after its merge report
   dfi_ecc_unpin_line      in     6      its cache line
   ecc_rd_bytes            out    64     the sector, one cycle after
                                         ``dfi_ecc_rd_valid``
   ecc_wr_hold             out    1      registered, no WR may be accepted while
                                         high
   dfi_ecc_wr_valid        in     1      cycle after the accept of a WR that uses
                                         ECC: write the sector, mark it valid and
                                         dirty, unpin the line
   dfi_ecc_wr_line         in     6
   dfi_ecc_wr_sector       in     3
   dfi_ecc_wr_bytes        in     64     the entry's check bytes
   dfi_fill_valid          in     1      fill beat from the PHY
   dfi_fill_line           in     6      cache line of the fill
   dfi_fill_beat           in     2      beat, sectors ``2*beat`` and ``2*beat+1``
   dfi_fill_entry          in     5      entry of the fill
   dfi_fill_data           in     128
   ecc_copy_valid          out    1      copy beat into a merge line
   ecc_copy_merge          out    3      merge line
   ecc_copy_beat           out    2      beat, sectors ``2*beat`` and ``2*beat+1``
   ecc_copy_data           out    128
   ecc_copy_sector_valid   out    2      valid bits of the two sectors
   ======================  =====  =====  ===========================================

``ecc_rd_bytes`` includes every sector write that has been presented on
``dfi_ecc_wr_*`` before the cycle of ``dfi_ecc_rd_valid``, whether or not it
has reached the cache RAM. A fill beat writes both cache banks when both of
its sectors are invalid, and a bank takes one write a cycle. A sector write
that meets a fill beat or an older queued write on its bank therefore waits
in a four-entry queue, which is forwarded to RD reads from its youngest
matching entry. The head of the queue is written in every cycle in which no
fill beat writes its bank. ``ecc_wr_hold`` is high in the cycle after the
queue is left with three or more entries, and ``pdm_dfi`` adds it to
``dfi_wr_hold`` for both ranks. The sector write of a WR accepted in the
cycle before the hold rose still finds the last entry free, so no sector
write is lost. The hold is low in every cycle that follows two consecutive
cycles without a fill beat writing a bank, so a held WR waits at most two
cycles beyond the end of a run of fill beats. A line with a queued sector
write is never chosen as a victim, so copies never need the queue. A copy
beat writes the merge line in full and records the two sector valid bits. The
RD of a partial write-back then writes only the sectors that were not valid.

The DFI unit computes check bytes and decodes read data. For a WRITE or RMW
line admitted with ``ecc_adm_use`` it encodes each admitted beat with its
strobes applied (bytes without a strobe taken as zero) and keeps the eight
check bytes of the entry. For a read-modify-write it decodes and corrects the
old line into the merge line and, because the code is linear, adds the check
bytes of the old bytes that the strobes do not cover to the stored ones. A
word that was uncorrectable and is not fully covered by the strobes gets the
poison pattern. A scrub merges in the same way with no byte strobed. Its entry
never holds beats, so its strobes and stored check bytes are taken as zero,
and its check bytes are those of the corrected line, with the poison pattern
for each uncorrectable word, which keeps its data. The WR of a scrub takes
every byte from its merge line. ``dfi_merge_valid`` is raised only after the entry's final
check bytes are stored. Read data of a RD that uses ECC is decoded in two
stages (syndrome, then correct and classify) with the check bytes captured at
RD issue, and ``chan_ret_err`` is set on every beat with an uncorrectable
word. Read data of a RD that uses ECC reaches ``chan_ret_*`` two cycles after
its PHY beat, one cycle later than without ECC, with its error report in the
same cycle. Fill beats reach ``dfi_fill_*`` one cycle after the PHY beat.
Beats of an ECC read-modify-write or a write-back RD are written into the
merge line two cycles after the PHY beat, and ``dfi_merge_valid`` follows the
last beat by three cycles (two with ECC off). The check bytes of a line are
kept per entry together with its strobes, so the merge line is first needed
at the RD. Merge lines number eight (``sched_cmd_merge[2:0]``). The error
reports of the channel are listed in the following table.

.. table:: ECC error reports of a channel

   ======================  =====  =====  ===========================================
   Signal                  Dir    Width  Meaning
   ======================  =====  =====  ===========================================
   chan_ce_valid           out    1      corrected words in a read beat
   chan_ce_count           out    2      number of them, 1 or 2
   chan_ce_addr            out    25     DRAM line, layout of ECC_CE_ADDR
   chan_ce_synd            out    8      syndrome of the higher-numbered word
   chan_ce_word            out    3      that word, 0 to 7
   chan_ce_rmw             out    1      found by a read-modify-write
   chan_ce_scrub           out    1      found by a scrub
   chan_ue_valid           out    1      uncorrectable words in a read beat
   chan_ue_count           out    2
   chan_ue_addr            out    25
   chan_ue_synd            out    8
   chan_ue_word            out    3
   chan_ue_rmw             out    1
   chan_ue_scrub           out    1      found by a scrub
   ======================  =====  =====  ===========================================

``chan_ce_rmw`` and ``chan_ce_scrub`` are never high together, and a scrub's
reports leave the RMW flag low. The scrub and poison reports are registered
and listed in the following table.

.. table:: Scrub and poison reports of a channel

   ======================  =====  =====  ===========================================
   Signal                  Dir    Width  Meaning
   ======================  =====  =====  ===========================================
   chan_scrub_done_valid   out    1      a scrub entry was freed, one cycle after
                                         its merge report or its
                                         ``dfi_wr_done_valid``
   chan_scrub_done_fixed   out    1      its WR was issued
   chan_scrub_done_uncorr  out    1      its line had an uncorrectable word
   chan_poison_valid       out    1      a WR beat of an RMW or scrub carries words
                                         with the poison pattern, in the cycle of
                                         that beat on ``phyN_wr_data``
   chan_poison_count       out    2      number of those words, 1 or 2
   ======================  =====  =====  ===========================================

A scrub whose line had only uncorrectable words issues no WR, so its words
are reported by ``chan_ue_*`` and never by ``chan_poison_*``.

ECC mode
--------

``pdm_ecc_mode`` (one instance) applies changes of ECC_CTRL.EN. It drives
``ecc_on`` and ``ecc_busy`` to the ports, channels and registers, holds the
ports' AR and AW acceptance low with ``ecc_hold`` while busy, and waits until
``port_idle`` and ``chan_idle`` have been high in two consecutive cycles of
the hold. ``ecc_busy`` and ``ecc_hold`` are the same signal. They are high
from the first cycle in which ``cfg_ecc_en`` differs from ``ecc_on``, ahead of
the sequence state, and that cycle can be the first of the two idle cycles. A
port's W buffer is not held and does not count in ``port_idle``. Turning ECC
off then raises ``ecc_flush_req`` to both channels, each of which admits a
write-back for every dirty cache line and raises ``ecc_flush_done`` once its
cache is clean, idle and invalidated. Turning ECC on raises ``ecc_inval`` for
one cycle, which invalidates both caches.

Sequencer to channel
--------------------

``pdm_fsw`` drives both channels with the signals listed in the following
table. Each channel answers on its own signals, suffixed by its index at the
top level. The sequencer and every channel output are registered.

.. table:: Sequencer and channel signals

   =======================  =====  =====  =========================================
   Signal                   Dir    Width  Meaning
   =======================  =====  =====  =========================================
   fsw_traffic_en           out    1      queue commands and refresh may issue
   fsw_init_seq_busy        out    1      initialization steps 1 to 4 run (the
                                          channel's ``fsw_init_busy``)
   fsw_tim_load             out    1      load the running set point's timing
                                          copy, refresh counters and CA delays
   fsw_pullin_req           out    1      pull refresh in (step 2)
   fsw_ref_hold             out    1      issue no new REFPB, REFAB, MRR or ZQ
   fsw_freq_window          out    1      between acknowledge and ready
   fsw_seq_valid            out    2      port command for channel N presented
   fsw_seq_cmd              out    4      PREA or MRW
   fsw_seq_rank             out    1
   fsw_seq_mrf              out    4      field of an MRW
   fsw_seq_mrv              out    16     value of an MRW, channel N in
                                          ``[8N +: 8]``
   chan_seq_accept          in     1      port command accepted in this cycle
   chan_pullin_done         in     1      every rank in use pulled in
   chan_ref_quiet           in     1      no refresh, ZQ calibration or MRR in
                                          progress and none presented
   chan_tim_idle            in     1      ``tim_spacing_busy`` low in the cycle
                                          before
   chan_drained             in     1      no queue command accepted for four
                                          cycles, no write data or read return
                                          in flight
   chan_prea_ready          in     2      PREA legal to the rank
                                          (``tim_prea_ready``)
   chan_mr_ready            in     2      MRW legal to the rank
                                          (``tim_mr_ready``)
   chan_rank_closed         in     2      every bank of the rank closed and
                                          tRPab passed
   =======================  =====  =====  =========================================

The port command (``fsw_seq_*``) is issued by ``pdm_refresh`` as a command
with ``ref_cmd_urgent`` set, after any urgent refresh of either rank, once the
timing engine shows it legal
(``tim_prea_ready`` or ``tim_mr_ready`` of its rank) and no accepted command
masks it, whether or not traffic is enabled. It is held until
``chan_seq_accept``, which is high in its accept cycle, and the sequencer
lowers the valid of that channel in the next cycle. The port carries the slot
MRWs of switch step 1, which run beside traffic. The direct ``seq_cmd_*`` path
is used by initialization and, while traffic is stopped, for the PREA and
FSP-OP writes of the blackout and of an abort. It is always accepted, so the
sequencer issues a command on it only when ``chan_prea_ready`` or
``chan_mr_ready`` of the rank is high on both channels, and ignores those
inputs for three cycles after its own command to the rank. Its
``seq_cmd_mrv`` is 16 bits wide, channel N in ``[8N +: 8]``. Both halves
are equal except in the VREF_DQ and VREF_CA writes of initialization and the
VREF_DQ writes of the slot write of a CA training session, which carry each
channel's own code.

At a later initialization ``fsw_traffic_en`` falls and ``fsw_init_seq_busy``
rises in the same cycle, and ``fsw_reset_n`` and ``fsw_cke`` fall three
cycles after that at the earliest, once ``chan_drained`` of both channels is
high. A channel must therefore accept no command of its own later than the
cycle after the rise of ``fsw_init_seq_busy``, so that the last one leaves
its PHY command register before the DRAM reset.

Each channel registers ``fsw_tim_load`` and gives its copy to its timing
engine, refresh engine and ``pdm_dfi``, so every unit of a channel takes the
load one cycle after the sequencer raises it, and the timing load of the
sections on those units is this copy. The values sampled at the load are
steady across both cycles. The running set point's register views follow
``fsw_run_sp``, which is unchanged from three cycles before the load until
the next tagged ready, and ``fsw_freq_window`` is low. The sequencer raises
``fsw_traffic_en`` and lowers ``fsw_ref_hold`` no earlier than two cycles
after its load, and issues the first MRW of a DQ training that follows a
switch no earlier than four cycles after it, so no command reaches a channel
before the channel's copy.
``fsw_cat_run`` rises with the sequencer's load at the start of a session and
is not delayed, because the training engine reads no loaded value. Its first
pattern leaves at least two cycles after the rise, after the channel's copy.

While ``fsw_ref_hold`` is high the refresh engine keeps counting ticks and
debt but presents no refresh or maintenance command of its own, except the
ZQLATCH of a calibration started before the hold-off, and holds no bank in
``ref_block``. ``ref_quiet`` is high while the hold-off is in force, no
refresh command of its own is presented or in the pick pipeline, no
calibration lies between ZQSTART and ZQLATCH and no MRR awaits its response.
``chan_drained`` also requires that no MRR has been accepted in the last four
cycles. A port command whose valid is lowered before its accept is never
issued. While
``fsw_freq_window`` is high its tick counts with the shorter of the scaled
per-bank intervals of ``cfg_trefi`` and ``cfg_tgt_trefi``, the TREFI of the
running and of the requested set point from ``pdm_regs``. ``pdm_dfi`` takes
the running set point's CA_DELAY fields of its channel
(``cfg_ca_delay[11:0]``, rank 1 in the upper half) into the registers that
drive ``phyN_ca_delay0`` and ``phyN_ca_delay1`` when ``fsw_tim_load`` is
high.

Training engine
---------------

``pdm_catrain`` (one per channel) runs the sweep of section 8.1 under the
control of the sequencer, which runs the session steps of section 8.2. Its
signals are listed in the following table. Every output is registered.

.. table:: Training engine signals

   ====================  =====  =====  =============================================
   Signal                Dir    Width  Meaning
   ====================  =====  =====  =============================================
   fsw_cat_start         in     1      pulse: a new training of the rank begins at
                                       attempt 1, clearing the saved place
   fsw_cat_rank          in     1      rank under training, stable from start to
                                       done
   fsw_cat_run           in     1      T is clocked and tFC has passed, so points
                                       may be swept
   ref_margin_ok         in     1      every rank in use of the channel has a debt
                                       of at most POSTPONE less MARGIN
   cfg_vref_min          in     7      CAT_CFG0 fields
   cfg_vref_max          in     7
   cfg_vref_step         in     4
   cfg_tap_step          in     4
   cfg_min_width         in     6
   cfg_vref_settle       in     8      CAT_CFG1 fields
   cfg_delay_settle      in     8
   cfg_patterns          in     4
   cat_session_end       out    1      level: stopped at a point boundary with no
                                       pattern in flight, because the margin ran
                                       out or the rank's training ended
   cat_rank_done         out    1      level: the rank's training has ended
   cat_rank_fail         out    1      with cat_rank_done: both attempts failed
   cat_attempt_fail      out    1      one-cycle pulse: the first attempt failed
                                       and the repeat starts
   cat_res_tap           out    6      with cat_rank_done and not fail: delay
   cat_res_vref          out    7      chosen VREF(CA) code
   cat_res_width         out    6      fine window width
   cat_delay_valid       out    1      cat_delay drives the CA delay of the rank
                                       under training
   cat_delay             out    6      tap under test
   phy_ca_valid          out    1      raw CA pattern, as the PHY port
   phy_ca_rank           out    1
   phy_ca_pattern        out    6
   phy_ca_vref           out    7
   phy_ca_sample_valid   in     1      sampled pattern, in order, as the PHY port
   phy_ca_sample         in     6
   ====================  =====  =====  =============================================

While ``fsw_cat_run`` is low the engine sends no pattern and keeps its place.
When ``fsw_cat_run`` rises it waits VREF_SETTLE plus DELAY_SETTLE cycles
before its first pattern, because the clock has just changed and the CA delay
of the rank has just been taken over. A change of code also returns the tap to
0 and waits the same sum. ``cat_session_end`` is high while run is high and
the engine has stopped, and it falls in the cycle after run falls. A point
started while ``ref_margin_ok`` was high is always completed.

A fine pass with no passing tap fails at every MIN_WIDTH, zero included. A
TAP_STEP of zero is taken as one.

The engine reads CAT_CFG0 and CAT_CFG1 throughout a training, and the VREF
choice rebuilds each coarse code from VREF_MIN and VREF_STEP. Neither register
may therefore be written while CAT_STATUS.BUSY is set, and a training during
which either changes has undefined results.

Sequencer to training engine
----------------------------

The sequencer runs the sessions of section 8.2 and drives both training
engines with the signals listed in the following table. Channel answers are
suffixed by the channel at the top level, as for the switch.

.. table:: Sequencer, training and register signals

   =======================  =====  =====  =========================================
   Signal                   Dir    Width  Meaning
   =======================  =====  =====  =========================================
   fsw_cat_start            out    1      pulse to both engines: a rank's
                                          training begins
   fsw_cat_rank             out    1      rank under training
   fsw_cat_run              out    1      T clocked and tFC passed
   chan_cat_session_end     in     2      per channel, as cat_session_end
   chan_cat_rank_done       in     2      per channel, as cat_rank_done
   chan_cat_rank_fail       in     2      per channel, as cat_rank_fail
   chan_cat_res_tap         in     12     channel c in ``[6c +: 6]``
   chan_cat_res_vref        in     14     channel c in ``[7c +: 7]``
   chan_cat_res_width       in     12     channel c in ``[6c +: 6]``
   fsw_cat_commit           out    1      pulse to pdm_regs: store the results
                                          of fsw_cat_rank for set point
                                          fsw_cat_sp, both channels
   fsw_cat_sp               out    2      set point under training
   fsw_cat_status           out    8      CAT_STATUS word
   fsw_irq_cat_done         out    1      pulse: a training ended with every
                                          rank trained
   fsw_irq_cat_fail         out    1      pulse: a rank failed twice
   regs_cat_start           in     1      pulse, CAT_CTRL.START written 1
   cfg_cat_target           in     2      CAT_CTRL.TARGET
   cfg_cat_needs            in     4      CAT_CTRL.NEEDS
   cfg_cat_trained          in     4      per set point: TRAINED set for every
                                          rank in use of both channels
   cfg_tgt_vref_default     in     16     VREF_CA register of fsw_tgt_sp
   =======================  =====  =====  =========================================

At ``fsw_cat_commit`` the register block writes, for each channel, either the
tap into CA_DELAY, the code into CAT_VREF and the width into CAT_WIDTH with
TRAINED set and FAILED clear, or, for a failed rank, FAILED set and TRAINED
clear together with FSW_CTRL.USABLE of the set point cleared. A software
write in the same cycle loses only the fields the commit writes. ``cfg_tgt_vref_ca`` of
the target view carries CAT_VREF for each trained rank and the VREF_CA
register otherwise, so switch step 1 writes trained codes. The session's CBT
commands, slot writes and FSP_WR go on the direct path with traffic stopped,
and the per-channel VREF_CA write of step 7 on the port. During a session a
timing load at each clock change keeps refresh counting from the running
clock, and the CA delay of the rank under training is driven by
``cat_delay`` while ``cat_delay_valid`` is high.

DQ trainer and tracker
----------------------

Each channel has one ``pdm_dqtrain`` and one ``pdm_dqdrift``. The trainer
instances ``pdm_train_sweep`` once per lane for the run, window and centre
logic, and ``pdm_catrain`` instances the same unit, so both engines measure
windows the same way. The signals of the sweep unit are listed in the
following table.

.. table:: Sweep unit signals

   =======================  =====  =====  =========================================
   Signal                   Dir    Width  Meaning
   =======================  =====  =====  =========================================
   swp_restart              in     1      start of an attempt: runs, windows and
                                          the widest window cleared
   swp_window_clear         in     1      start of the fine pass: run and window
                                          cleared
   swp_point                in     1      a point has ended, with its result
   swp_pass                 in     1      the point passed
   swp_tap                  in     6      tap of the point
   swp_store                in     1      end of a coarse code: its window is
                                          written to entry swp_index and taken as
                                          the widest if it is wider
   swp_index                in     5      coarse code index
   swp_scan_start           in     1      centre taken from the widest window and
                                          the table scan started
   swp_scan                 in     1      level: the scan may proceed
   swp_last                 in     5      index of the last coarse code
   swp_peer_pass            in     1      the code also passes for the other
                                          lane, 1 where no other lane counts
   swp_grid                 in     1      1: the chosen code is the lower middle
                                          swept code of the run (DQ), 0: it is
                                          ``(v0 + v1) >> 1`` (CA)
   cfg_code_base            in     7      first coarse code
   cfg_code_step            in     4      code step
   cfg_min_width            in     6      MIN_WIDTH
   swp_found                out    1      a coarse window exists
   swp_entry_pass           out    1      the scanned entry holds the centre tap
   swp_scan_done            out    1      the last entry is scanned in this
                                          cycle, so swp_choice holds from the next
   swp_choice_found         out    1      some code passed in the scan
   swp_choice               out    7      chosen code
   swp_res_tap              out    6      middle of the fine window
   swp_res_width            out    6      fine width, 63 for all 64 taps
   swp_width_ok             out    1      fine width at least MIN_WIDTH and not
                                          zero
   swp_run_first            out    6      first tap of the current run
   swp_run_len              out    7      length of the current run
   =======================  =====  =====  =========================================

The table is read one entry a cycle, and an entry is scanned in the cycle
after its read. The outputs are decoded from registers of the unit without
a further register stage. The scan rebuilds each code from ``cfg_code_base``
and ``cfg_code_step``, so these must hold still from the first point of the
coarse pass to the end of the scan.

The signals of the trainer are listed in the following table. Directions are
those of ``pdm_dqtrain``.

.. table:: DQ trainer signals

   =======================  =====  =====  =========================================
   Signal                   Dir    Width  Meaning
   =======================  =====  =====  =========================================
   fsw_dqt_start            in     1      start training of one rank (pulse)
   fsw_dqt_rank             in     1      rank to train
   fsw_dqt_run              in     1      the trainer owns the command slot; low
                                          stops it at once
   ref_margin_ok            in     1      a leveling tap fits the refresh margin
   ref_pullin_done          in     1      refresh pulled in
   ref_pending              in     1      refresh or ZQ has a command waiting,
                                          or a calibration is open
   tim_mr_ready             in     2      MRW legal to the rank
   tim_mpc_rd_ready         in     1      RDDQ_CAL or RD_FIFO legal
   tim_mpc_wr_ready         in     1      WR_FIFO legal
   dfi_acc_valid            in     1      a command was accepted
   dfi_train_rd_valid       in     1      beat of a trainer read
   dfi_train_rd_data        in     128    its data
   phy_wl_valid             in     1      leveling sample returned
   phy_wl_level             in     2      its levels
   drift_count_valid        in     1      measurement done (baseline)
   drift_count              in     16     its count
   drift_base_fail          in     1      baseline given up after four late
                                          runs (pulse)
   cfg_lev_samples          in     4      DQT_CFG0 fields
   cfg_lev_run              in     4
   cfg_lev_settle           in     8
   cfg_delay_settle         in     8
   cfg_vref_settle          in     8
   cfg_rd_vref_min          in     7      DQT_CFG1 fields
   cfg_rd_vref_max          in     7
   cfg_rd_vref_step         in     4
   cfg_tap_step             in     4
   cfg_min_width            in     6
   cfg_wr_vref_min          in     7      DQT_CFG2 fields
   cfg_wr_vref_max          in     7
   cfg_wr_vref_step         in     4
   cfg_patterns             in     4
   cfg_rd_pat_a             in     8      DQT_CFG3 fields
   cfg_rd_pat_b             in     8
   dqt_cmd_valid            out    1      command on the sequencer path
   dqt_cmd                  out    4      MRW or MPC
   dqt_cmd_rank             out    1
   dqt_cmd_mrf              out    4      field or MPC operation
   dqt_cmd_mrv              out    8      MRW value or FIFO seed
   dqt_pullin_req           out    1      pull refresh in before leveling
                                          and the baseline
   dqt_lev_hold             out    2      per rank, in write leveling, from the
                                          entry MRW on the port to the exit MRW
   dqt_lane_valid           out    1      lane fields below drive the rank's
                                          lane ports
   dqt_lane_wl_delay        out    12     per lane, under test
   dqt_lane_wr_delay        out    12
   dqt_lane_rd_delay        out    12
   dqt_lane_rd_vref         out    14
   phy_wl_pulse             out    1      one DQS pulse
   dqt_osc_req              out    1      ask the tracker for one measurement
   dqt_rank_done            out    1      rank finished (level)
   dqt_rank_fail            out    1      rank failed both attempts (level)
   dqt_attempt_fail         out    1      one attempt failed (pulse), with
                                          its step and lane below
   dqt_fail_step            out    2      1 leveling, 2 read eye, 3 write eye
   dqt_fail_lane            out    1
   dqt_res_wl               out    12     results, per lane
   dqt_res_wr               out    12
   dqt_res_rd               out    12
   dqt_res_rd_vref          out    14
   dqt_res_vref_dq          out    7      per rank
   dqt_res_base             out    16     oscillator baseline
   =======================  =====  =====  =========================================

The trainer's commands take the direct sequencer path of ``pdm_dfi`` while
``fsw_dqt_run`` is high. The trainer keeps every bank closed and issues a
command only when its permit is up and no command was accepted on the
channel in the three cycles before. It issues no command while
``ref_pending`` is high, except the MRW that leaves leveling in a cycle in
which ``ref_margin_ok`` is low. Refresh keeps every command of a rank in
leveling out of its pick, so the exit waits only for refresh and ZQ commands
and an open calibration of the other rank. The margin covers a leveling tap
and not such a wait, so an exit with the margin out goes first.

Every output is registered except ``dqt_cmd_valid`` and ``phy_wl_pulse``,
which are also gated by ``fsw_dqt_run`` in their own cycle, so nothing goes
out in the first cycle in which the run is low. A command cut off in this way
is issued again once the run is back. ``dqt_lev_hold`` is decoded from
registers without a further register stage. A point or leveling tap in
progress when the run falls is dropped and run again in full after the data
and samples in flight have returned.
When the run rises the trainer waits VREF_SETTLE plus
DELAY_SETTLE cycles, or LEV_SETTLE cycles during leveling, before its next
point, because the lane ports have just been taken over. A change of tap is
followed by DELAY_SETTLE cycles, a change of read VREF code or an MRW of
VREF_DQ by VREF_SETTLE plus DELAY_SETTLE cycles, and a leveling entry or a
change of leveling tap by LEV_SETTLE cycles.

During leveling both lanes are set to the same tap, and the sweep ends when
both lanes have their result or after tap 63. Each lane keeps the first run
of LEV_RUN high taps that it finds. During the eye sweeps the delay of both
lanes steps together, and in the coarse read pass both lanes share the read
VREF code. A lane whose coarse pass has no passing point fails its step there,
the lowest such lane being logged, and a write eye in which no code passes
at the centre taps of both lanes fails on lane 0. A LEV_SAMPLES, LEV_RUN or
TAP_STEP of zero is taken as one. A PATTERNS of zero issues no read, so every
eye point passes.

``dqt_attempt_fail`` is pulsed for the first failed attempt as the repeat
starts, and for the second in the cycle in which ``dqt_rank_done`` rises with
``dqt_rank_fail``. Each pulse carries the failing step and lane on
``dqt_fail_step`` and ``dqt_fail_lane``, which then hold until the next
start. The results and the fail flag are held while ``dqt_rank_done`` is high.

The signals of the tracker are listed in the following table. Directions are
those of ``pdm_dqdrift``.

.. table:: Drift tracker signals

   =======================  =====  =====  =========================================
   Signal                   Dir    Width  Meaning
   =======================  =====  =====  =========================================
   fsw_traffic_en           in     1      traffic runs; a fall drops a
                                          measurement in progress
   fsw_tim_load             in     1      a set point was loaded
   cfg_drift_en             in     1      DQT_CTRL.DRIFT_EN
   cfg_two_ranks            in     1
   cfg_interval             in     24     running set point's DRIFT_INTERVAL
   cfg_run                  in     16     its RUN
   cfg_tmrw                 in     8      its tMRW, the shortest run, taken at
                                          each load
   cfg_tpc                  in     8      its TPC, signed
   cfg_limit                in     7      its LIMIT
   cfg_trained_wr           in     24     trained write delays of the running
                                          set point, per rank and lane
   cfg_baseline             in     32     its baselines, per rank
   dqt_osc_req              in     1      one measurement for the trainer
   fsw_dqt_rank             in     1      its rank
   tim_osc_ready            in     2      OSC_START and OSC_STOP legal
   tim_mrr_ready            in     2      MRR legal
   dfi_acc_valid            in     1      a command was accepted
   dfi_acc_cmd              in     4      its name
   dfi_acc_rank             in     1      its rank
   dfi_drift_accept         in     1      tracker command accepted
   dfi_mrr_valid            in     1      MRR response
   dfi_mrr_src              in     1      0 refresh, 1 tracker
   dfi_mrr_value            in     8
   dfi_upd_done             in     1      update window done, delay changed
   drift_cmd_valid          out    1      MPC or MRR, taken ahead of the
                                          scheduler
   drift_cmd                out    4
   drift_cmd_rank           out    1
   drift_cmd_mrf            out    4
   drift_upd_req            out    1      update window request (held until
                                          done)
   drift_upd_rank           out    1
   drift_upd_delay          out    12     new write delay per lane
   drift_measured           out    2      a measurement at the running set
                                          point has set the rank's correction
   drift_count_valid        out    1      a measurement finished
   drift_count_rank         out    1      its rank
   drift_count              out    16
   drift_corr               out    16     correction per rank, signed
   drift_limit              out    1      a correction reached LIMIT (pulse)
   drift_base_fail          out    1      a trainer request gave up after its
                                          fourth late run (pulse)
   =======================  =====  =====  =========================================

The tracker times its commands from the permits as refresh does. A command
presented in cycle ``c`` had its permit in cycle ``c-2``, and no command of
the same rank that holds back an MRW or MRR (REFAB, MRW, MRR, ZQLATCH, CBT
entry or exit, or MPC), nor for an MRR any RD, WR, MRR or MPC, was accepted
in cycles ``c-3`` to ``c-1``. Row and column traffic therefore never delays
a tracker command. OSC_STOP is presented one run after the accept of
OSC_START, the run being the largest of RUN at that accept, four and the
tMRW of the last load.
It goes ahead of an OSC_START or MRR that is waiting, and a stop that is
still on time goes ahead of a late one. A rank whose stop is accepted late
is not read, and after its fourth late run in a row ``drift_measured`` of
the rank is set with its correction unchanged. The ranks due are started in
rank order, and after the last stop the counts of the runs stopped on time
are read in rank order. Each result opens its
update window, held until ``dfi_upd_done``, and the next rank is read after
the done. A trainer request is measured at the rank given with it, returns
its count on ``drift_count`` and changes no correction, window or measured
flag. A trainer request whose stop was late is measured again, and after
its fourth late run in a row ``drift_base_fail`` pulses instead of a count.
``drift_count_rank`` lets the register block keep DRIFT_STATUS per rank.

``pdm_dfi`` accepts tracker commands after the sequencer's and urgent
refresh and ahead of the scheduler's and other refresh, tags the MRR
tracking record with its source, holds WR and WR_FIFO to a rank from an
update request until the window is done and while its ``drift_measured``
bit is low after a switch, holds every WR of the channel after a drift
limit as section 15.5 describes, and routes RDDQ_CAL and RD_FIFO beats to
the trainer. Its signals for DQ training and tracking, beside the
tracker's and the trainer's above, are listed in the following table.

.. table:: DFI signals of DQ training and tracking

   =======================  =====  =====  =========================================
   Signal                   Dir    Width  Meaning
   =======================  =====  =====  =========================================
   cfg_drift_en             in     1      DQT_CTRL.DRIFT_EN
   cfg_lane_wl              in     24     running set point's DQ_WL fields, per
                                          rank and lane
   cfg_lane_wr              in     24     its DQ_WR fields
   cfg_lane_rd              in     24     its DQ_RD delay fields
   cfg_lane_rd_vref         in     28     its DQ_RD VREF fields
   cfg_dq_stale             in     1      STALE bit of the running set point
   drift_limit              in     1      the channel's own limit pulse
   chan_peer_limit          in     1      ``drift_limit`` of the other channel
   dfi_acc_mrf              out    4      field name or MPC operation of the
                                          accepted command
   dfi_wr_hold              out    2      to ``pdm_sched``: WRs to the rank are
                                          held (window, first measurement, drift
                                          limit or ``ecc_wr_hold``)
   phy_lane_wl_delay        out    24     lane ports, registered
   phy_lane_wr_delay        out    24
   phy_lane_rd_delay        out    24
   phy_lane_rd_vref         out    28
   =======================  =====  =====  =========================================

``dfi_wr_hold`` is decoded from registers of the tracker and the lane logic
in the cycle it applies, and it also includes the registered ``ecc_wr_hold``
of the channel's ECC unit. The scheduler forms no WR candidate of a held rank
and withdraws a presented WR whose rank became held inside its pick loop,
so it offers its other commands instead. ``pdm_dfi`` also refuses a WR to a
held rank, and the cycle is then left to refresh and the tracker.
A WR_FIFO comes on the sequencer path, which is always accepted, so the
sequencer issues none to a rank in an update window. ``dfi_upd_done`` pulses
in the cycle in which the new delay is on the port. That is the cycle after
the request when the rank has no write burst in flight, and otherwise two
cycles after the last beat of the rank's last WR was on ``phyN_wr_data``.
RDDQ_CAL and RD_FIFO push a tracking record of kind TRAIN (6), whose beats
leave on ``dfi_train_rd_valid`` one cycle after the PHY beat, as plain reads
do. ``pdm_timing`` spaces MPC commands by the rules of
section 15.2 and drives ``tim_mpc_rd_ready`` and ``tim_mpc_wr_ready``.
``pdm_refresh`` takes ``fsw_dqt_busy`` from the sequencer, holds MR4 polling
while it is high and runs at the quarter rate with derating until its first
MR4 read after it, and drives ``ref_pending``. It takes ``dqt_lev_hold``
from the trainer and sends no command to a rank in leveling (section 5.3).
``ref_pending`` is high only while a refresh or ZQ command of the engine is in
its pick or can enter it in that cycle, or while a calibration is open, so no
such command is presented in the cycle after it is low. None of them waits on
a command of the trainer. While the trainer leaves the command bus free
outside leveling, ``ref_pending`` therefore falls within two calibration times
(ZQSTART to ZQLATCH of each rank) and the spacing of a refresh command.

Sequencer to DQ registers
-------------------------

The sequencer records each DQ training and drives the register block with
the signals listed in the following table. Channel answers carry the
channel in their slices, channel 0 low, as for CA training.

.. table:: Sequencer and DQ register signals

   =======================  =====  =====  =========================================
   Signal                   Dir    Width  Meaning
   =======================  =====  =====  =========================================
   fsw_dqt_busy             out    1      FSP_WR write, training, VREF(DQ)
                                          write-back or the refresh quiet wait
                                          that ends them in progress
   fsw_dqt_hold             out    1      pulse: rank 0 passed on both channels,
                                          copy its results
   fsw_dqt_commit           out    1      pulse: every rank passed, write the
                                          results of fsw_dqt_sp, set VALID and
                                          clear STALE
   fsw_dqt_stale            out    1      pulse: a retraining failed, set STALE
   fsw_dqt_sp               out    2      set point under training (the running
                                          set point)
   fsw_dqt_unusable         out    4      pulse per set point: clear USABLE
   fsw_init_fail            out    1      STATUS.INIT_FAIL
   fsw_irq_dqt_fail         out    1      pulse: an attempt failed
   fsw_dqt_fail_valid       out    1      pulse with the DQT_FAIL_LOG fields
   chan_dqt_rank_done       in     2      per channel, as dqt_rank_done
   chan_dqt_rank_fail       in     2      per channel, as dqt_rank_fail
   chan_dqt_attempt_fail    in     2      per channel, as dqt_attempt_fail
   chan_drift_measured      in     4      channel c rank r at bit 2c + r
   chan_drift_limit         in     2      per channel, as drift_limit
   regs_dqt_retrain         in     1      pulse, DQT_CTRL.RETRAIN written 1
   cfg_tgt_vref_dq          in     28     DQ_VREF code of fsw_tgt_sp, index
                                          2c + r in ``[7i +: 7]``
   cfg_tgt_dq_valid         in     1      VALID of fsw_tgt_sp
   =======================  =====  =====  =========================================

The trainer of each channel holds its results from ``dqt_rank_done`` until
the next ``fsw_dqt_start``, so the register block takes rank 1 from the
trainers and rank 0 from its copy. When both channels fail an attempt in
the same cycle, DQT_FAIL_LOG names channel 0.
