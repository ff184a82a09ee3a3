..
   ============================================================================
   interface.rst : ports, timing, reset and register map
   ============================================================================

==================================
Chegutu-TIADC interface
==================================

1. Ports
========

The block ``chg_tiadc`` has one clock, one reset, a converter input, an
AXI4-Stream master, an APB4 slave and an interrupt line. Its only parameter is
the configuration struct ``CFG`` (LANES, WIDTH and COEF_W, written L, W and C
below). The ports are listed in the following table.

=================  =====  =============  ==================================================
Port               Dir    Width          Description
=================  =====  =============  ==================================================
clk                in     1              core clock, 320 MHz in the reference flow
rst_n              in     1              asynchronous reset, active low
adc_valid          in     1              the word on adc_data is valid
adc_data           in     L*W            L samples, lane 0 in the least significant bits
adc_ovr            in     L              overrange bit of each lane
m_axis_tvalid      out    1              corrected word valid
m_axis_tdata       out    L*SLOT         corrected samples, sign-extended to SLOT bits
m_axis_tuser       out    L              input overrange or output saturation, per lane
psel               in     1              APB4 select
penable            in     1              APB4 enable
pwrite             in     1              APB4 write
paddr              in     12             APB4 byte address
pwdata             in     32             APB4 write data
pstrb              in     4              APB4 write strobes
pprot              in     3              APB4 protection, ignored
prdata             out    32             APB4 read data
pready             out    1              APB4 ready
pslverr            out    1              APB4 error
irq                out    1              interrupt, active high level
=================  =====  =============  ==================================================

SLOT is 8 for W = 8 and 16 for W = 12 or 14. Lane 0 is the earliest sample in
time. The input words are never stalled and the stream has no ``tready``.

2. Reset
========

``rst_n`` resets the block's control state asynchronously. Its release is
synchronized by two flops, so the block leaves reset at the second rising
edge of ``clk`` after ``rst_n`` rises. The first cycle after that edge is
called the first cycle after reset. While the block is in reset:

* ``m_axis_tvalid``, ``m_axis_tdata``, ``m_axis_tuser``, ``pready``,
  ``pslverr``, ``prdata`` and ``irq`` are low,
* converter words are ignored,
* an APB access waits and is served after reset ends.

The converter word presented in the first cycle after reset is the first word
of block 0, and an APB access in that cycle is served normally. A reset in
mid-traffic discards every word in the pipeline, the statistics, the banks,
the step state and every control register, which return to their reset
values.

3. Converter input and stream output
====================================

3.1 Timing
----------

The latency is 8 cycles for every build. The word presented on ``adc_data``
in cycle t appears on ``m_axis_tdata`` in cycle t + 8, with ``m_axis_tvalid``
equal to the ``adc_valid`` of cycle t. ``adc_data`` and ``adc_ovr`` of an
invalid word are ignored and the word is taken as zeros. Its neighbors
therefore see zero samples. When ``m_axis_tvalid`` is low, ``m_axis_tdata``
and ``m_axis_tuser`` are zero.

3.2 Output samples
------------------

Each output sample is the correction of the input sample by the active bank,
exactly as given in the design specification (section 2.3), sign-extended to
its slot. The ``m_axis_tuser`` bit of a lane is the OR of its input overrange
bit and its output saturation flag.

3.3 Blocks
----------

The engine divides time into blocks of 2^n + 128 cycles, counted from the
first cycle after reset whatever the valid bits. n is the current gear's
BLOCK_LOG2, sampled at each block start. The first 2^n words of a block form
its statistics window. The coefficient bank can change only between the
last word of one block and the first word of the next (on the stream, the
first word of a block is filtered by the new bank).

4. APB4 slave
=============

4.1 Transfers
-------------

Every transfer has at least one wait state. The slave acts at the end of the
first access cycle (``psel`` and ``penable`` high) in which the block is out
of reset and the per-block sequence is not running. A read returns the
register contents of the acting cycle, and a write takes effect at the end of
the acting cycle. ``pready`` is high in the next cycle, together with
``prdata`` and ``pslverr``, and the transfer ends there. The per-block
sequence runs for 3*L + 55 cycles once per block, so a transfer waits at most
3*L + 56 cycles.

``pprot`` is ignored. A write must have ``pstrb`` equal to 4'b1111. Reserved
bits read as zero and ignore writes. The clamps and the bank fields, which
are signed and narrower than 32 bits, are sign-extended on read and take the
low bits of ``pwdata`` on write. LOW_POWER of QUAL is signed as well but
reads as its own 6 bits, beside the other fields of the register.

4.2 Errors
----------

A transfer ends with ``pslverr`` high and has no effect in the following
cases:

* an address that is not in the register map, including a lane number of L or
  more and ``paddr[1:0]`` not zero,
* a write to a read-only register,
* a write with ``pstrb`` other than 4'b1111,
* a write to the shadow bank, a write to a staged clamp register, or a write
  to CTRL with COMMIT set, while the engine owns the shadow bank (STATUS
  ENGINE_OWNS) or a swap is pending (STATUS SWAP_PENDING),
* a write to CTRL with COMMIT set while a staged minimum exceeds its maximum.

A read of a failing address returns zero.

5. Register map
===============

5.1 Summary
-----------

The registers are 32 bits wide at word-aligned byte addresses. The map is
summarized below. RO is read-only, RW read-write, W1C write one to clear, and
W1S a write-one action bit that reads as zero.

=========  ===============  ======  ==================================================
Address    Name             Access  Contents
=========  ===============  ======  ==================================================
0x000      ID               RO      0x43484701
0x004      CONFIG           RO      build parameters
0x008      CTRL             RW      enable, mode, commit, counter clear
0x00C      STATUS           RO      ownership, swap, gear, guard state
0x010      IRQ_STATUS       W1C     interrupt causes
0x014      IRQ_ENABLE       RW      interrupt enables
0x018      OVR_STICKY       W1C     sticky overrange per lane
0x01C      VERDICT          RO      last block's verdict
0x020      METRIC           RO      last block's guard metric
0x024      QUAL             RW      qualifier settings
0x028      CLIP_LIMIT       RW      clipping freeze limit
0x02C      GUARD            RW      guard and gear settings
0x030      FREEZE           RW      field freeze thresholds
0x040      GEAR_ACQ         RW      acquisition gear, 8 words
0x060      GEAR_TRK         RW      tracking gear, 8 words
0x080      COUNTERS         RO      12 event counters
0x0C0      CLAMP            RW      staged clamps, 8 words
0x0E0      CLAMP_FORCE      RO      clamps in force, 8 words
0x100      STAT_GLOBAL      RO      snapshot block values, 7 words
0x400      STAT_LANE        RO      snapshot lane values, 12 words per lane
0x800      BANK_ACTIVE      RO      active bank, 4 words per lane
0x900      BANK_SHADOW      RW      shadow bank, 4 words per lane
0xA00      BANK_GOOD        RO      last-good bank, 4 words per lane
=========  ===============  ======  ==================================================

5.2 CONFIG (0x004, RO)
----------------------

=======  ========  ==============
Bits     Field     Value
=======  ========  ==============
4:0      LANES     L
12:8     WIDTH     W
20:16    COEF_W    C
27:24    LATENCY   8
=======  ========  ==============

5.3 CTRL (0x008, RW)
--------------------

=====  ===============  =====  =============================================
Bits   Field            Reset  Description
=====  ===============  =====  =============================================
0      ENABLE           0      adaptation enable, sampled at each block start
1      MAGNITUDE        0      0 sign mode, 1 magnitude mode
8      COMMIT           0      W1S, requests a swap of the shadow bank
9      CLEAR_COUNTERS   0      W1S, clears every counter
=====  ===============  =====  =============================================

A write whose COMMIT is refused (section 4.2) leaves ENABLE and MAGNITUDE
unchanged as well.

5.4 STATUS (0x00C, RO)
----------------------

=======  ===============  ===================================================
Bits     Field            Description
=======  ===============  ===================================================
0        ENGINE_OWNS      the engine owns the shadow bank
1        SWAP_PENDING     a swap (update, revert or commit) is pending
2        COMMIT_PENDING   the pending swap is a commit
3        GEAR             0 acquisition, 1 tracking
4        ARMED            a good block since reset or the last commit
5        BLOCK_ENABLED    the current block began with ENABLE set
11:8     BAD_RUN          consecutive qualified blocks above REVERT_BOUND
20:16    BLOCK_LOG2       n of the current block
=======  ===============  ===================================================

In reset BLOCK_ENABLED is 0 and BLOCK_LOG2 is 14, the acquisition reset value.

5.5 IRQ_STATUS (0x010, W1C) and IRQ_ENABLE (0x014, RW)
------------------------------------------------------

Each cause sets its IRQ_STATUS bit. ``irq`` is high while any IRQ_STATUS bit
is set together with its IRQ_ENABLE bit. IRQ_ENABLE resets to zero. The
causes are listed below.

===  ============  ===========================================================
Bit  Cause         Set when
===  ============  ===========================================================
0    BLOCK_DONE    a per-block sequence ends (every block)
1    SWAP          a swap lands
2    COMMIT_DONE   a commit's swap lands
3    GEAR_CHANGE   the gear changes
4    FREEZE        a block is frozen
5    REVERT        the guard reverts
6    OVERRANGE     a valid input word has an overrange bit set
7    STREAM_GAP    an invalid input word follows a valid one
8    OUT_SAT       a valid output word has a saturated lane
===  ============  ===========================================================

Input events are taken from the input register. For a word presented in
cycle t, OVERRANGE, STREAM_GAP, OVR_STICKY and the STREAM_GAPS counter change
at the end of cycle t+1. Output events are taken from the stream register, so
OUT_SAT and SAT_WORDS change at the end of cycle t+8, the cycle in which the
word is on the stream. The per-block causes change at the end of the decision
cycle, and SWAP and COMMIT_DONE at the end of the cycle after the swap edge.
The return to acquisition after a commit (STATUS GEAR, GEAR_CHANGE) is taken
at the same edge as COMMIT_DONE.

5.6 OVR_STICKY (0x018, W1C)
---------------------------

Bit m is set when a valid input word has lane m's overrange bit set.

5.7 VERDICT (0x01C, RO) and METRIC (0x020, RO)
----------------------------------------------

VERDICT holds the last decided block. METRIC holds that block's guard metric,
saturated to 32 bits. Both reset to zero.

=====  ============  ========================================================
Bits   Field         Description
=====  ============  ========================================================
5:0    REASONS       disabled, aborted, low power, clipping, degenerate,
                     coherent (bits 0 to 5)
6      QUALIFIED     no freeze reason
7      B_FREEZE      B frozen: its sensitivity apart from G, or outside the
                     pair sums, below the FREEZE threshold
8      S_FREEZE      S frozen: its sensitivity below the FREEZE threshold
9      GOOD          the block was good
10     REVERT        the block was reverted
11     VALID         a block has been decided since reset
12     B_ALT_HOLD    the alternating component of B's changes was removed
=====  ============  ========================================================

B_FREEZE, S_FREEZE and B_ALT_HOLD are formed for every block with power,
qualified or not, and are clear when the block has no power. The tests are
given in section 5.3.3 of the design specification.

5.8 QUAL (0x024), CLIP_LIMIT (0x028), GUARD (0x02C) and FREEZE (0x030), RW
---------------------------------------------------------------------------

The fields are listed below. Unlisted bits read as zero. Each FREEZE shift
sets its threshold at 2^-shift of the squared block power (of h_G times it
for B_DET_SHIFT, design specification section 5.3.3).

==========  =======  ===============  =====  ===================================
Register    Bits     Field            Reset  Use
==========  =======  ===============  =====  ===================================
QUAL        5:0      LOW_POWER        4      signed, low power freeze threshold
QUAL        12:8     DEGEN_SHIFT      (1)    degenerate test
QUAL        20:16    COH_SHIFT        4      coherent test on alt sums
QUAL        28:24    MEAN_SHIFT       6      mean spread limit, 2^-MEAN_SHIFT of
                                             full scale
CLIP_LIMIT  24:0     CLIP_LIMIT       16     clipping freeze limit
GUARD       3:0      REVERT_COUNT     4      bad blocks before a revert
GUARD       31:16    ACQ_UPDATES      64     updates before tracking
FREEZE      4:0      B_DET_SHIFT      10     B freeze, sensitivity apart from G
FREEZE      12:8     B_SENS_SHIFT     4      B freeze, sensitivity outside the
                                             pair sums
FREEZE      20:16    S_SENS_SHIFT     10     S freeze
==========  =======  ===============  =====  ===================================

(1) DEGEN_SHIFT resets to 18 - 2*log2(LANES): 16, 14, 12 and 10 at 2, 4, 8
and 16 lanes.

The four registers therefore read 0x06040C04 (QUAL, eight lanes), 0x00000010
(CLIP_LIMIT), 0x00400004 (GUARD) and 0x000A040A (FREEZE) after reset. QUAL
reads 0x06041004, 0x06040E04 and 0x06040A04 at 2, 4 and 16 lanes.

The mean spread limit is absolute, so it must stay above the spread of the
converter's own lane offsets. The reset value of 6 (1.56% of full scale)
suits offsets within +-0.5% of full scale per lane. A converter with larger
offsets needs a lower MEAN_SHIFT, and one with smaller offsets can take a
higher one, which catches weaker tones (design specification, section 5.4).

5.9 GEAR_ACQ (0x040) and GEAR_TRK (0x060), RW
---------------------------------------------

Each gear has eight words. The reset values of the default build are given
below.

======  =======  ============  =========  =========  ==========================
Offset  Bits     Field         ACQ reset  TRK reset  Use
======  =======  ============  =========  =========  ==========================
0x00    4:0      BLOCK_LOG2    14         16         n
0x00    10:8     UP_RUN        2          3          same signs to raise q
0x00    20:16    LEAK_SHIFT    0          0          0 disables leakage
0x04    4:0      Q_MIN         2          0          step bounds of K
0x04    12:8     Q_MAX         12         2
0x04    20:16    Q_INIT        8          2
0x08    4:0      Q_MIN         6          2          step bounds of G
0x08    12:8     Q_MAX         11         6
0x08    20:16    Q_INIT        8          6
0x0C    4:0      Q_MIN         6          3          step bounds of S
0x0C    12:8     Q_MAX         11         6
0x0C    20:16    Q_INIT        7          6
0x10    4:0      Q_MIN         2          0          step bounds of B
0x10    12:8     Q_MAX         11         3
0x10    20:16    Q_INIT        7          3
0x14    31:0     GOOD_BOUND    L<<(C+1)   L<<(C+1)   guard metric bound
0x18    31:0     REVERT_BOUND  L<<(C+2)   L<<(C+2)   guard metric bound
0x1C    4:0      SHIFT_MIN     1          2          magnitude-mode shift of K
0x1C    7:5      SHIFT_SPAN    3          0
0x1C    12:8     SHIFT_MIN     0          3          magnitude-mode shift of G
0x1C    15:13    SHIFT_SPAN    7          0
0x1C    20:16    SHIFT_MIN     0          0          magnitude-mode shift of S
0x1C    23:21    SHIFT_SPAN    7          0
0x1C    28:24    SHIFT_MIN     0          8          magnitude-mode shift of B
0x1C    31:29    SHIFT_SPAN    7          0
======  =======  ============  =========  =========  ==========================

Every field of the gear words reads back as written. BLOCK_LOG2 is limited
to 8 to 24 where a block start samples it, and the step exponent to 0 to
C - 2 where it is used (design specification, sections 3.2 and 6.2).

In other builds every reset step bound is that of the default build plus
C - 18, with the offsets below, limited to 0 to C - 2.

* The 16-lane builds take a further 2 from Q_MIN of S.
* The 16-lane builds add 3 to the acquisition Q_MIN of K, and 4, 3 and 3 to
  the tracking Q_MIN, Q_MAX and Q_INIT of K.
* The 14-bit builds of two and four lanes take a further 2 from the tracking
  Q_MIN of G and S.

BLOCK_LOG2, UP_RUN and LEAK_SHIFT are the same in every build, and so is the
word at 0x1C except in the acquisition gear of the 16-lane builds, where the
SHIFT_SPAN of S resets to 0 (0xE000E061 in place of 0xE0E0E061). The
resulting step bounds (Q_MIN/Q_MAX/Q_INIT) are listed below. The reasons are
given in section 9.1 of the design specification.

===========  =======  =======  =======  =======  =====  =====  =====  =====
Build        ACQ K    ACQ G    ACQ S    ACQ B    TRK K  TRK G  TRK S  TRK B
===========  =======  =======  =======  =======  =====  =====  =====  =====
default      2/12/8   6/11/8   6/11/7   2/11/7   0/2/2  2/6/6  3/6/6  0/3/3
b2w8c14      0/8/4    2/7/4    2/7/3    0/7/3    0/0/0  0/2/2  0/2/2  0/0/0
b4w14c20     4/14/10  8/13/10  8/13/9   4/13/9   2/4/4  2/8/8  3/8/8  2/5/5
b16w14c20    7/14/10  8/13/10  6/13/9   4/13/9   6/7/7  4/8/8  3/8/8  2/5/5
b16w8c14     1/8/4    2/7/4    0/7/3    0/7/3    0/1/1  0/2/2  0/2/2  0/0/0
b2w14c20     4/14/10  8/13/10  8/13/9   4/13/9   2/4/4  2/8/8  3/8/8  2/5/5
===========  =======  =======  =======  =======  =====  =====  =====  =====

In magnitude mode the step state of each field runs from SHIFT_MIN to
SHIFT_MIN + SHIFT_SPAN (limited to 31) instead of Q_MIN to Q_MAX, and starts
at SHIFT_MIN where sign mode starts at Q_INIT (design specification, section
6.2).

5.10 COUNTERS (0x080 to 0x0AC, RO)
----------------------------------

The counters are 32 bits, saturate at all ones and are cleared by
CTRL CLEAR_COUNTERS. They reset to zero.

=======  ===============  =================================================
Address  Counter          Counts
=======  ===============  =================================================
0x080    BLOCKS           decided blocks
0x084    UPDATES          qualified blocks that were not reverted
0x088    REVERTS          reverts
0x08C    FRZ_DISABLED     blocks frozen for each reason, one counter per
0x090    FRZ_ABORTED      reason, a block with several reasons counting in
0x094    FRZ_LOW_POWER    each
0x098    FRZ_CLIPPING
0x09C    FRZ_DEGENERATE
0x0A0    FRZ_COHERENT
0x0A4    B_FROZEN         qualified blocks with B frozen
0x0A8    STREAM_GAPS      STREAM_GAP events
0x0AC    SAT_WORDS        valid output words with a saturated lane
=======  ===============  =================================================

5.11 CLAMP (0x0C0, RW) and CLAMP_FORCE (0x0E0, RO)
--------------------------------------------------

Each block holds eight C-bit signed words in the order K_MIN, K_MAX, G_MIN,
G_MAX, S_MIN, S_MAX, B_MIN, B_MAX. Every minimum resets to -2^(C-1) and every
maximum to 2^(C-1) - 1. CLAMP holds the staged clamps, which take force at the
next commit. CLAMP_FORCE shows the clamps in force.

5.12 Statistics (0x100 and 0x400, RO)
-------------------------------------

The statistics registers show the snapshot of the last window. near_sum and
wide_sum are the all-lane sums at lags d - 1 and d + 1 (design
specification, section 4.1). The block values are given below.

=======  ================  ==================================================
Address  Name              Contents
=======  ================  ==================================================
0x100    NEAR_SUM_LO       near_sum bits 31:0
0x104    NEAR_SUM_HI       near_sum upper bits, sign-extended
0x108    WIDE_SUM_LO       wide_sum bits 31:0
0x10C    WIDE_SUM_HI       wide_sum upper bits, sign-extended
0x110    CLIP_COUNT        window words with an input overrange bit
0x114    SAT_COUNT         window words with a saturated lane
0x118    SNAP_INFO         bit 0 aborted, bit 1 enabled, 12:8 n,
                           bit 16 a snapshot has been taken since reset,
                           25:24 lag d of the window (2 or 3)
=======  ================  ==================================================

Lane m's values start at 0x400 + 0x40*m. The offsets below each hold the low
and high word of one statistic. The high word of ``power`` is zero-extended
and the others are sign-extended. Offsets 0x30 to 0x3C are not mapped.

=======  ==========
Offset   Statistic
=======  ==========
0x00     mean
0x08     power
0x10     pair
0x18     lag
0x20     alt
0x28     far
=======  ==========

A read of any low word also copies the high word of the same statistic into a
holding register, and a read of any high word returns the holding register.
Reading the low word and then the high word of a statistic therefore gives a
consistent value even across a snapshot.

5.13 Banks (0x800, 0x900, 0xA00)
--------------------------------

Field f of lane m of a bank is at the bank's base + 0x10*m + 4*f, with f = 0
to 3 for K, G, S and B. The active and last-good banks are read-only. A
write to the shadow bank is saturated to the clamp of its field in force.

6. Where requests meet
======================

The following table gives the outcome wherever two requests can meet on one
register, bank or block boundary. An APB write acts at the end of its acting
cycle (section 4.1), and a block start is the edge that loads the block's
first word into the input register.

=================================================  ===========================================
Case                                               Outcome
=================================================  ===========================================
CTRL ENABLE written at a block-start edge          the block samples the old value
BLOCK_LOG2 of the current gear written at a        the block uses the old value
block-start edge
gear change decided and BLOCK_LOG2 written         independent, the next block start takes
                                                   the values in force at its edge
commit acting at the edge of a swap point          the commit's swap lands at the next swap
                                                   point
shadow write, commit or clamp write while a swap   refused with PSLVERR
is pending or the engine owns the shadow bank
ENABLE cleared in mid-block                        the current block stays enabled, the engine
                                                   keeps the shadow bank until its swap lands
update and revert decided on one block             the revert wins
good block and revert on one block                 cannot meet, a good block never reverts
APB access while the per-block sequence runs       waits until the sequence ends
interrupt cause and its W1C clear at one edge      the cause wins, the bit stays set
overrange and its W1C clear at one edge            the overrange wins
counter increment and CLEAR_COUNTERS at one edge   the clear wins
IRQ_ENABLE written while a cause is set            irq follows from the next cycle
low word read and snapshot load at one edge        the read and the holding register take the
                                                   old snapshot
engine write and software write to the shadow      cannot meet (ownership)
swap point during the per-block sequence           cannot meet, the sequence ends at least 14
                                                   cycles before the next block start
two lanes                                          both outer samples of a lane are the other
                                                   lane, at the previous and next full-rate
                                                   instants
reset in mid-block                                 the block is discarded, block 0 starts in
                                                   the first cycle after reset
=================================================  ===========================================
