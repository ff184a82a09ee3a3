..
   ============================================================================
   iqc_interface.rst : I/Q corrector ports, timing, reset and registers
   ============================================================================

=================================
Chegutu I/Q corrector interface
=================================

1. Ports
========

The block ``chg_iqc`` has one clock, one reset, an AXI4-Stream slave input,
an AXI4-Stream master output, an APB4 slave and an interrupt line. Its only
parameter is the configuration struct ``CFG`` (SAMPLES, WIDTH, TAPS and
COEF_W, written S, W, T and C). The ports are listed in the following table.

=================  =====  ============  =====================================================
Port               Dir    Width         Description
=================  =====  ============  =====================================================
clk                in     1             core clock, 320 MHz in the reference flow
rst_n              in     1             asynchronous reset, active low
s_axis_tvalid      in     1             input beat valid
s_axis_tdata       in     2*S*SLOT      S complex samples
s_axis_tuser       in     S             input overrange, per sample
m_axis_tvalid      out    1             output beat valid
m_axis_tdata       out    2*S*SLOT      S corrected samples, sign-extended
m_axis_tuser       out    S             input overrange or output saturation, per sample
psel               in     1             APB4 select
penable            in     1             APB4 enable
pwrite             in     1             APB4 write
paddr              in     12            APB4 byte address
pwdata             in     32            APB4 write data
pstrb              in     4             APB4 write strobes
pprot              in     3             APB4 protection, ignored
prdata             out    32            APB4 read data
pready             out    1             APB4 ready
pslverr            out    1             APB4 error
irq                out    1             interrupt, active-high level
=================  =====  ============  =====================================================

SLOT is 8 for W = 8 and 16 otherwise. Sample s of a beat holds I in slot 2s
and Q in slot 2s + 1, slot 0 in the least significant bits, and sample 0 is
the earliest. The input reads the low W bits of each slot. Neither stream has
``tready``, and the input is never stalled.

2. Reset
========

``rst_n`` resets the block's control state asynchronously. Its release
passes a two-flop synchronizer, so the block leaves reset at the second rising
edge of ``clk`` after ``rst_n`` rises, and the cycle after that edge is the
first cycle after reset. While the block is in reset ``m_axis_tvalid``,
``m_axis_tdata``, ``m_axis_tuser``, ``pready``, ``pslverr``, ``prdata`` and
``irq`` are low, input beats are ignored, and an APB access waits until reset
ends. A beat presented in the first cycle after reset is taken, and an APB
access in that cycle is served normally. A reset in mid-traffic discards every
beat in the pipeline and returns the statistics, the banks, the step state and
every control register to their reset values.

3. Streams
==========

A beat presented with ``s_axis_tvalid`` high in cycle t appears on the output
in cycle t + 7 with ``m_axis_tvalid`` high. An idle input beat gives an idle
output beat seven cycles later, with ``m_axis_tdata`` and ``m_axis_tuser``
zero, and leaves the sample history and the block count unchanged. The
output sample is the filter of the design specification (section 3.1) with
the active bank of the beat's block. The output tuser bit of a sample is set
when its input overrange bit was set or its I or Q saturated.

4. APB4 slave
=============

4.1 Transfers
-------------

Every access takes one wait state: ``pready`` is low in the first cycle of the
access phase and high in the second, which completes the transfer. Read data
are the register's value in the first cycle of the access phase. A write, and
the decision whether it ends with an error, take place in the completing
cycle, and its effect is visible from the next cycle. ``pprot`` is ignored.

4.2 Errors
----------

An access ends with ``pslverr`` high, and has no effect, when:

* the address is not a mapped word of section 5 (including words past the
  build's taps and the unused words of a window),
* a write goes to a read-only register,
* a write has ``pstrb`` other than all ones,
* a write to the shadow bank or the staged clamps, or a write of CTRL with
  COMMIT set, meets the engine owning the shadow bank or a pending swap
  (design specification, section 7.3),
* a write of CTRL with COMMIT set while a staged clamp minimum lies above its
  maximum.

A CTRL write refused for either reason changes no bit of CTRL.

4.3 Requests that meet
----------------------

The outcome where two requests meet on one register or bank is given in the
following table. All other requests are ordered by their cycle.

===================================  ===========================================================
Requests in one cycle                Outcome
===================================  ===========================================================
W1C of an IRQ_STATUS bit and a       the bit stays set
new cause of it
W1C of an OVR_STICKY bit and a new   the bit stays set
overrange of that sample
CLEAR_COUNTERS and a counted event   the counter reads zero
commit and the first beat of a       the block is not enabled; the swap lands at the next block
block                                start and the first update follows one block later
write of a setting and the first     the block uses the old value
beat of a block
RESTART and a valid beat             the beat belongs to the current block; the next valid beat
                                     starts a block
shadow or clamp write and the first  the write is taken when the previous block does not own the
beat of a block                      shadow bank; an enabled block's sequence later rewrites
                                     every shadow field
===================================  ===========================================================

A commit, shadow writes and clamp writes never meet an engine write, because
the ownership rule refuses them.

5. Register map
===============

5.1 Summary
-----------

The map is given in the following table. Words are 32 bits at word-aligned
byte addresses. Multi-bit figures wider than 32 bits take a low word and a
high word, the high word sign-extended.

==========  ==============  ======  ==============================================
Address     Name            Access  Contents
==========  ==============  ======  ==============================================
0x000       ID              RO      0x43485101
0x004       CONFIG          RO      build parameters
0x008       TIMING          RO      latency, lead-in, guard, sequence length
0x00C       CTRL            RW      enable, mode, commit, restart, counter clear
0x010       STATUS          RO      ownership, swap, gear, guard state
0x014       IRQ_STATUS      W1C     interrupt causes
0x018       IRQ_ENABLE      RW      interrupt enables
0x01C       OVR_STICKY      W1C     sticky input overrange per sample position
0x020       VERDICT         RO      last block's verdict
0x024       METRIC          RO      last block's guard metric
0x028       QUAL            RW      qualifier and guard settings
0x02C       CLIP_LIMIT      RW      clipping freeze limit
0x040       GEAR_ACQ        RW      acquisition gear, words 0 to 6
0x060       GEAR_TRK        RW      tracking gear, words 0 to 6
0x080       COUNTERS        RO      12 event counters
0x0C0       CLAMP           RW      staged clamps, 4 words
0x0D0       CLAMP_FORCE     RO      clamps in force, 4 words
0x100       STAT_BLOCK      RO      snapshot block values, 7 words
0x200       STAT_LAG        RO      snapshot lag sums, 8 words per lag at 0x20 * k
0x800       BANK_ACTIVE     RO      active bank, one word per field
0x880       BANK_SHADOW     RW      shadow bank, one word per field
0x900       BANK_GOOD       RO      last-good bank, one word per field
0x980       ECONST          RO      active bank's constant e, 4 words
==========  ==============  ======  ==============================================

5.2 Fields
----------

The fields of each register are given in the following table. Bits not listed
read zero and ignore writes.

===============  ======  ==============  =======  ===========================================
Register         Bits    Field           Reset    Description
===============  ======  ==============  =======  ===========================================
CONFIG           3:0     SAMPLES         S
CONFIG           12:8    WIDTH           W
CONFIG           20:16   TAPS            T
CONFIG           28:24   COEF_W          C
TIMING           3:0     LATENCY         7        cycles from input to output
TIMING           11:8    LEAD            LEAD     lead-in beats
TIMING           23:16   GUARD           128      guard beats
TIMING           31:24   DONE            100      cycles from the window end to the results
CTRL             0       ENABLE          0        adaptation enable
CTRL             1       MAGNITUDE       1        1 magnitude mode, 0 sign mode
CTRL             8       COMMIT          0        write 1 to commit the shadow bank, reads 0
CTRL             9       RESTART         0        write 1 to start a new block, reads 0
CTRL             10      CLEAR_COUNTERS  0        write 1 to clear every counter, reads 0
STATUS           0       ENGINE_OWNS     0        the engine owns the shadow bank
STATUS           1       SWAP_PENDING    0        a swap waits, until the edge that loads it
STATUS           2       COMMIT_PENDING  0        the pending swap is a commit
STATUS           3       GEAR            0        0 acquisition, 1 tracking
STATUS           4       ARMED           0        the guard may revert
STATUS           5       BLOCK_ENABLED   0        the current block is enabled
STATUS           6       SEQ_BUSY        0        a block's sequence runs
STATUS           11:8    BAD_RUN         0        consecutive bad blocks
STATUS           20:16   BLOCK_LOG2      0        n of the current block
IRQ_STATUS       6:0     causes          0        see the cause table
IRQ_ENABLE       6:0     enables         0        irq = any enabled cause
OVR_STICKY       S-1:0   OVR             0        sample position s saw overrange
VERDICT          3:0     REASONS         0        disabled, low power, clipping, improper
VERDICT          8       TAPS_MOVED      0        the flag taps move of the design
                                                  specification (section 6.4), whether or
                                                  not a value changed
VERDICT          9       OFFSETS_MOVED   0        the flag offsets move, likewise
VERDICT          10      GOOD            0
VERDICT          11      REVERT          0
VERDICT          12      GEAR            0        gear of the block's steps
VERDICT          13      DONE            0        a block has ended since reset
METRIC           31:0    METRIC          0        guard metric, 16 fraction bits
QUAL             6:0     LOW_POWER       2W-17    signed, log2 of the mean power
QUAL             11:8    IMPROPER_SHIFT  2
QUAL             15:12   REVERT_COUNT    4        0 never reverts
QUAL             31:16   ACQ_UPDATES     48
CLIP_LIMIT       27:0    CLIP_LIMIT      16
gear word 0      4:0     BLOCK_LOG2      12, 16   written values limited to 8 .. 24
gear word 0      10:8    UP_RUN          3
gear word 0      20:16   LEAK_SHIFT      8        0 turns leakage off
gear words 1-4   4:0     Q_MIN                    words: offset sign, tap sign, offset
gear words 1-4   12:8    Q_MAX                    magnitude, tap magnitude; written
gear words 1-4   20:16   Q_INIT                   values limited to C - 2
gear word 5      31:0    GOOD_BOUND
gear word 6      31:0    BAD_BOUND
COUNTERS         31:0    count           0        wraps at 2^32
CLAMP, FORCE     C-1:0   limit           min/max  words: offset min, offset max, tap min,
                                                  tap max; reads sign-extended
STAT_BLOCK       \-      \-              0        words: SI low, SI high, SQ low, SQ high,
                                                  clip count, sat count, info
STAT info        4:0     BLOCK_LOG2      0        n of the snapshot's block
STAT info        8       ENABLED         0        the block was enabled (design
                                                  specification, section 7.3)
STAT info        9       MAGNITUDE       0
STAT info        10      GEAR            0        gear at the block start
STAT_LAG         \-      \-              0        words: II low, II high, QQ low, QQ high,
                                                  IQ low, IQ high, QI low, QI high
BANK words       C-1:0   field           0        field index order; reads sign-extended
ECONST           \-      \-              0        words: eI low, eI high, eQ low, eQ high
===============  ======  ==============  =======  ===========================================

Writes of a signed field take its low bits and ignore the rest. The reset
values of the gears and of the clamps (full C-bit range) are those of the
design specification, section 8.

5.3 Interrupt causes and counters
---------------------------------

The interrupt causes are given in the following table, by bit of IRQ_STATUS.
Each sets its bit at the edge of its event.

===  ===========  ===============================================================
Bit  Cause        Event
===  ===========  ===============================================================
0    BLOCK_DONE   a block's results become visible
1    SWAP         the active bank is loaded
2    GEAR         a block's sequence changes the gear
3    FREEZE       a block is frozen for low power, clipping or improper input
4    REVERT       a revert
5    OVERRANGE    an input sample with its overrange bit is in R0
6    SATURATION   an output sample saturates
===  ===========  ===============================================================

A beat presented in cycle t sets OVR_STICKY, COUNT_OVERRANGE and the
OVERRANGE cause from cycle t + 2 on, and a saturated sample on the output in
cycle t + 7 sets the SATURATION cause from cycle t + 8 on. A swap whose first
beat was presented in cycle t_b sets the SWAP cause and counts from cycle
t_b + 2 on, and a block's results set theirs from cycle E + 100 on.

The counters are given in the following table, by word of COUNTERS.

====  =================  ================================================
Word  Counter            Counts
====  =================  ================================================
0     BLOCKS             blocks whose results became visible
1     TAP_UPDATES        blocks with TAPS_MOVED set
2     OFFSET_UPDATES     blocks with OFFSETS_MOVED but not TAPS_MOVED
3     DISABLED           blocks frozen as disabled
4     LOW_POWER          blocks frozen for low power
5     CLIPPING           blocks frozen for clipping
6     IMPROPER           blocks frozen as improper
7     ABORTED            windows aborted by a restart
8     GOOD               good blocks
9     REVERTS            reverts
10    SWAPS              swaps
11    OVERRANGE          input samples with their overrange bit set
====  =================  ================================================
