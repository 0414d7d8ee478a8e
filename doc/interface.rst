Interface
=========

The engine is one block, ``mgb_top``, with a core clock, a front-end
sample port in its own clock domain, a time-mark input and pulse output,
an AXI4-Lite slave for control and an AXI4 master that writes records to
rings in system memory. The arithmetic rules behind the records are in the
specification (``specification.rst``).

Ports
-----

=================  ===  =====  ========  ==============================================
Port               Dir  Width  Clock     Meaning
=================  ===  =====  ========  ==============================================
clk_i              in   1      -         core clock, 480 MHz target
rst_ni             in   1      async     core reset, active low
fe_clk_i           in   1      -         front-end sample clock, 40.96 MHz nominal
fe_rst_ni          in   1      async     front-end reset, active low
fe_valid_i         in   1      fe_clk_i  sample valid, no ready (the front end cannot stall)
fe_i_i             in   4      fe_clk_i  in-phase code ``c``, level ``2c+1``
fe_q_i             in   4      fe_clk_i  quadrature code ``c``, level ``2c+1``
time_mark_i        in   1      async     time mark, rising edge captured
pulse_o            out  1      fe_clk_i  programmed pulse, registered
s_axil_aw*         -    -      clk_i     AXI4-Lite write address, 16-bit byte address
s_axil_w*          -    -      clk_i     AXI4-Lite write data, 32 bits, strobes
s_axil_b*          -    -      clk_i     AXI4-Lite write response
s_axil_ar*         -    -      clk_i     AXI4-Lite read address, 16-bit byte address
s_axil_r*          -    -      clk_i     AXI4-Lite read data and response
m_axi_aw*          -    -      clk_i     AXI4 write address, 40 bits, ID 4 bits
m_axi_w*           -    -      clk_i     AXI4 write data, 64 bits
m_axi_b*           -    -      clk_i     AXI4 write response
irq_o              out  4      clk_i     level interrupts
=================  ===  =====  ========  ==============================================

The AXI4-Lite signals are ``awaddr[15:0]``, ``awprot[2:0]`` (ignored),
``awvalid``, ``awready``, ``wdata[31:0]``, ``wstrb[3:0]``, ``wvalid``,
``wready``, ``bresp[1:0]``, ``bvalid``, ``bready``, ``araddr[15:0]``,
``arprot[2:0]`` (ignored), ``arvalid``, ``arready``, ``rdata[31:0]``,
``rresp[1:0]``, ``rvalid`` and ``rready``, each with the prefix
``s_axil_`` and the suffix ``_i`` or ``_o``.

The AXI4 master has write channels only: ``awid[3:0]`` (always 0),
``awaddr[39:0]``, ``awlen[7:0]`` (always 7), ``awsize[2:0]`` (always 3),
``awburst[1:0]`` (always INCR), ``awcache[3:0]`` (``0011``),
``awprot[2:0]`` (``000``), ``awvalid``, ``awready``, ``wdata[63:0]``,
``wstrb[7:0]`` (always all ones), ``wlast``, ``wvalid``, ``wready``,
``bid[3:0]``, ``bresp[1:0]``, ``bvalid`` and ``bready``, with the prefix
``m_axi_``. Every burst is one 64-byte record at a 64-byte aligned
address, so no burst crosses 4 KB. Up to 16 bursts are outstanding, on
one ID, and responses must return in order. W beats of a burst may
follow its AW handshake by any number of cycles and never precede it, so
the memory port must accept an address without waiting for its data.

``irq_o`` bits are level signals: bit 0 records, bit 1 acquisition, bit 2
time events, bit 3 errors (see `Interrupts`_).

Clocks and resets
-----------------

``clk_i`` and ``fe_clk_i`` are asynchronous, and ``fe_clk_i`` may run at
any frequency up to that of ``clk_i``. The sample rate (the rate of edges
with ``fe_valid_i`` high) may be any rate at which a block lasts at least
the per-block progress bound of the specification ("Per-block progress")
for the channels enabled. Because a sample takes an ``fe_clk_i`` edge,
words then come at least eight core cycles apart, as the acquisition
capture needs. Each reset asserts asynchronously and is released inside
the block through a reset synchronizer. Each side of every clock crossing
is reset only by its own domain's reset. The other domain's reset reaches
it as a synchronized request that clears it synchronously, so a reset in
one domain never changes a signal in the other domain asynchronously.

A core reset alone clears all core state and every channel enable. While
``rst_ni`` is low, and for two ``clk_i`` cycles after it rises while the
synchronized release passes, the AXI4-Lite slave holds ``awready``,
``wready``, ``arready``, ``bvalid`` and ``rvalid`` low, and the AXI4
master holds ``awvalid``, ``wvalid`` and ``bready`` low. As AXI requires, the interconnect ports
connected to both AXI interfaces must share ``rst_ni``, so no response
from before a reset arrives after it. The front-end side keeps counting
samples and the pulse output keeps its settings. The crossing drops words
until both sides run again. After the reset the first block whose first
word arrives is the first block processed. Software should quiesce the
engine first with the ``STOP`` bit and wait for ``IDLE``. When both resets
are applied together, as at power-up, and ``rst_ni`` is released first,
the crossing runs before word 0 of the new count arrives, so block 0 is the
first block processed. If ``fe_rst_ni`` is released first, block 0 can be
passed over.

A front-end reset restarts the sample count at zero. ``fe_valid_i`` is
ignored while ``fe_rst_ni`` is low and at the first 31 ``fe_clk_i`` rising
edges after it rises, so sample 0 is the first sample presented at the
32nd rising edge or later. Edges are counted from the first rising edge
after ``fe_rst_ni`` rises, and ``fe_rst_ni`` must not rise within the
setup and hold window of a rising edge (the testbenches release it between
rising edges). The delay lets the sample crossing restart first. Its
restart takes the two release synchronizers and two round trips of a
handshake between the clock domains, at most 26 edges when ``fe_clk_i``
runs as fast as ``clk_i``, so the crossing runs before word 0 is complete
at the 39th edge. The effects of a front-end reset alone on channels,
commits, commands and the epoch schedule are given in the specification
("Front-end reset"). The time-mark capture and pulse settings in the
front-end domain are cleared by it, so the pulse stays low until new
settings are applied.

Sample crossing latency
-----------------------

Eight accepted samples are packed into a word in the front-end domain. The
word crosses through an eight-deep Gray-pointer FIFO. After a restart the
reader waits until four words are present and from then on takes one word
each time the fill exceeds three, so the fill stays at three between
writes. Every word thus leaves the FIFO three word periods plus three to
five core cycles after it was written, the spread being synchronizer
uncertainty. At 40.96 Msps with every sample valid that is 592 to 597 ns.
The ring write follows two core cycles later. Nothing is inserted or
deleted. A word that finds the FIFO full is dropped and counted, and its
block is lost. Words that arrive while a core reset stops the crossing, or
while the core is leaving that reset, are discarded without a count. A
word that still finds the crossing restarting after a front-end reset
would be dropped and counted in the same way, but the rule for sample 0 in
`Clocks and resets`_ keeps that from happening.

Dropped words are counted in the front-end domain and the count travels
with the next word that gets through, so FIFO_DROPS and the FIFO_DROP
interrupt follow the gap rather than the drop. A gap in the word index
makes the block being filled lost, every block skipped over lost, and the
block where the gap ends lost if the gap ends inside it. Each lost block
is reported once, in block order, as an event record.

The core tells a front-end restart from its own reset as follows. The
crossing restarts once after every core reset, and that restart is not
reported. Any later restart before the next core reset is a front-end
restart. It makes the block being filled lost and is then handled as the
specification's "Front-end reset" describes. A front-end reset that
overlaps a core reset is not reported. A restart that arrives while the
marker of the previous one still waits, with no ready block between them,
is merged with it. The blocks of the count between them then get no
block-lost event but are counted in BLOCKS_LOST, as the specification
describes.

Time mark
---------

``time_mark_i`` is synchronized into the front-end domain by two flops
and its rising edge is detected in the next flop. The captured index is
the index that the next accepted sample will receive, read at the
``fe_clk_i`` edge that detects the edge. That edge is the third or fourth
``fe_clk_i`` rising edge after the mark, depending on where the mark falls
against the clock. A mark that comes while the previous capture is still
crossing to the core, or while the core is in reset, is counted as an
overrun and not captured. The overrun count crosses with the next captured
mark, so MARK_OVERRUNS and the MARK_OVERRUN interrupt follow that mark. A mark input that is already high when the
front-end reset ends is not an edge.

``time_mark_i`` must stay high, and low between marks, for at least two
``fe_clk_i`` periods. The synchronizer can miss a shorter mark, which is
then neither captured nor counted as an overrun. A mark that rises and
falls while ``fe_clk_i`` is stopped is lost in the same way.

Pulse output
------------

The pulse settings (target ``T``, width ``W`` in samples, period ``P`` in
samples, enable) are written to registers and sent to the front-end
domain as a whole by writing ``PULSE_CTRL``. At the ``fe_clk_i`` edge
that accepts sample ``n``, ``pulse_o`` is loaded with 1 if
``T + kP <= n < T + kP + W`` for some ``k >= 0`` (only ``k = 0`` when
``P`` is zero), and with 0 otherwise. The pulse thus rises at the edge
that accepts sample ``T``. Between accepted samples ``pulse_o`` holds.
``W`` must be at least 1 and below ``P`` when ``P`` is not zero. A target
that has already passed when the settings arrive gives no pulse until
``T + kP`` reaches a future sample. The target then advances by ``P`` at
each accepted sample until it is at or ahead of the sample, so the first
pulse can come a few periods later than the first ``T + kP`` in the future
when ``P`` is small. Settings that arrive at an ``fe_clk_i`` edge take
effect from the next sample accepted after that edge.

Register access rules
---------------------

* Every register is 32 bits at a 4-byte aligned address, and address bits
  1:0 are ignored. Register writes must set all four strobes. A register write with any strobe clear is
  answered with SLVERR and changes nothing. Code-memory writes honour
  byte strobes.
* An address that maps to no register gets DECERR, for reads and writes.
  In a build with fewer channels, signal entries or code-memory words than
  the full engine, the registers of the missing ones are unmapped.
* Reserved and unimplemented bits read as zero, and STAGE_CFG bits 255:138
  are not stored.
* A write to a read-only register is answered with SLVERR and changes
  nothing. A read of a write-only register returns zero with OKAY.
* The slave handles one read and one write at a time, and a read and a
  write can be in progress together. When a read and a write of the same
  register are accepted in the same cycle, the read returns the value
  before the write.
* AW and W may arrive in either order or together. The write is performed
  when both have arrived.
* Registers marked W1C clear the bits written as 1.
* Counters are 32 bits, saturate at their maximum and are cleared by a
  write of any value. An event in the same cycle as the clearing write is
  kept. A new interrupt event wins over a write-one-to-clear of its bit in
  the same cycle.

Register map
------------

Global
~~~~~~

=======  =================  ====  ====================================================
Offset   Name               Type  Fields
=======  =================  ====  ====================================================
0x0000   ID                 RO    ``0x4D474201``
0x0004   CTRL               RW    [0] STOP: finish the current block, then start no
                                  visit and produce no tracking record until
                                  cleared (the acquisition engine is not held)
0x0008   STATUS             RO    [0] IDLE: stopped, no visit in progress, no
                                  capture armed or running, no search or snapshot
                                  dump running, no acquisition event waiting,
                                  record queue empty and no burst outstanding;
                                  [1] FE_RUNNING: the crossing runs;
                                  [2] STOPPED: the correlator is halted by STOP
0x000C   CHAN_ERROR_LO      W1C   channel error flags, channels 0 to 31
0x0010   CHAN_ERROR_HI      W1C   channel error flags, channels 32 to 63
0x0014   CHAN_ENABLE_LO     RO    channel enables, channels 0 to 31
0x0018   CHAN_ENABLE_HI     RO    channel enables, channels 32 to 63
0x0020   IRQ_STATUS         W1C   interrupt status (see `Interrupts`_)
0x0024   IRQ_ENABLE         RW    interrupt enables, same bits
0x0030   SAMPLE_INDEX_LO    RO    index of the next sample expected by the core,
                                  low half; reading it latches the high half.
                                  A word is counted in the core cycle in which
                                  it is written into the ring (or would be, in a
                                  lost block)
0x0034   SAMPLE_INDEX_HI    RO    high half latched by the last LO read
0x0038   BLOCK_INDEX_LO     RO    index of the last block whose visits completed,
                                  low half; reading it latches the high half
0x003C   BLOCK_INDEX_HI     RO    high half latched by the last LO read
0x0040   FIFO_DROPS         CNT   words dropped and counted by the crossing (see
                                  `Sample crossing latency`_). The drops of a
                                  gap travel with the word after it and are
                                  then added one per core cycle, so a gap of
                                  224 words is complete in FIFO_DROPS about
                                  224 cycles after that word
0x0044   BLOCKS_LOST        CNT   blocks lost for any reason, including those of a
                                  count abandoned by merged front-end restarts. A lost
                                  block is counted when its block-lost event leaves
                                  the ingest, at most one event ahead of the
                                  correlator, so a block lost to a busy slot while
                                  STOP holds the correlator is in SLOT_BUSY at once
                                  and in BLOCKS_LOST only after STOP is cleared. The
                                  blocks of an abandoned count are counted, one per
                                  cycle, from the merge.
0x0048   SLOT_BUSY          CNT   blocks lost because their ring slot was busy
0x004C   MARK_OVERRUNS      CNT   time marks lost to an overrun
0x0050   QUEUE_DROPS        CNT   records dropped because the record queue was full
=======  =================  ====  ====================================================

Timebase
~~~~~~~~

=======  =================  ====  ====================================================
Offset   Name               Type  Fields
=======  =================  ====  ====================================================
0x0100   MARK_INDEX_LO      RO    last captured time-mark index, low half
0x0104   MARK_INDEX_HI      RO    high half
0x0108   MARK_COUNT         RO    number of marks captured since reset
0x0110   PULSE_TARGET_LO    RW    pulse target sample index, low half
0x0114   PULSE_TARGET_HI    RW    high half
0x0118   PULSE_WIDTH        RW    pulse width in samples
0x011C   PULSE_PERIOD       RW    pulse period in samples, 0 for a single pulse
0x0120   PULSE_CTRL         RW    [0] ENABLE, [31] BUSY (RO); a write sends target,
                                  width, period and ENABLE to the front-end domain;
                                  a write while BUSY gets SLVERR and sends nothing.
                                  BUSY is set while settings cross, while the
                                  front-end domain is in reset, and after a reset
                                  of either domain until the two domains have
                                  completed their restart handshake, so a write
                                  then gets SLVERR.
0x0130   EPOCH_START_LO     RW    first measurement epoch sample index, low half
0x0134   EPOCH_START_HI     RW    high half
0x0138   EPOCH_PERIOD       RW    epoch period in samples, at least 512
0x013C   EPOCH_CTRL         RW    [0] ENABLE; writing 1 loads the schedule from
                                  START and PERIOD; writing 0 stops it; a period
                                  below 512 with ENABLE gets SLVERR
=======  =================  ====  ====================================================

Channel staging and commit
~~~~~~~~~~~~~~~~~~~~~~~~~~

The staging registers hold one commit. Writing COMMIT copies them, with
COMMIT_BLOCK, into a pending entry.

=======  ======================  ====  =================================================
Offset   Name                    Type  Fields
=======  ======================  ====  =================================================
0x0200   STAGE_CFG0..7           RW    channel configuration word, bits 32k+31..32k
         (0x0200 + 4k)                 in STAGE_CFGk (see `Channel configuration`_)
0x0220   STAGE_CODE_INDEX        RW    [23:0] prompt chip index at sample 0, which
                                       must be below the signal's code length ``L``.
                                       COMMIT does not check it.
0x0224   STAGE_CODE_FRAC         RW    prompt chip fraction at sample 0
0x0228   STAGE_CODE_RATE         RW    code rate
0x022C   STAGE_CARRIER_RATE      RW    carrier rate (signed)
0x0230   STAGE_CARRIER_PHASE_LO  RW    carrier phase, low half (fraction)
0x0234   STAGE_CARRIER_PHASE_HI  RW    carrier phase, high half (cycles)
0x0238   STAGE_LFSR1_STATE       RW    register 1 state for chip ``P_INT - 1``
0x023C   STAGE_LFSR2_STATE       RW    register 2 state for chip ``P_INT - 1``
0x0240   STAGE_LFSR1_COUNT       RW    [23:0] register 1 step count for that chip
0x0244   STAGE_LFSR2_COUNT       RW    [23:0] register 2 step count for that chip
0x0248   STAGE_INT_COUNT         RW    [7:0] code epochs up to the first boundary
0x024C   STAGE_PERIOD_INDEX      RW    [15:0] period index
0x0250   COMMIT_BLOCK_LO         RW    target block, low half
0x0254   COMMIT_BLOCK_HI         RW    [22:0] target block, high bits
0x0258   COMMIT                  WO    [5:0] channel, [8] START (1 start or reprogram,
                                       0 stop); SLVERR if the channel already has a
                                       pending commit, if all entries are in use, if
                                       ``int_periods`` or ``int_count`` is zero, if
                                       ``int_count`` exceeds ``int_periods``, or if
                                       the signal's tap offsets are out of range
0x025C   COMMIT_CANCEL           WO    [5:0] channel; cancels its pending commit
                                       (event ``commit cancelled``); OKAY if none
                                       or if the channel does not exist
0x0260   COMMIT_STATUS           RO    [7:0] entries in use
=======  ======================  ====  =================================================

NCO commands
~~~~~~~~~~~~

=======  =================  ====  ====================================================
Offset   Name               Type  Fields
=======  =================  ====  ====================================================
0x0280   CMD_CARRIER_RATE   RW    new carrier rate (signed)
0x0284   CMD_CODE_RATE      RW    new code rate
0x0288   CMD_BLOCK_LO       RW    target block, low half
0x028C   CMD_BLOCK_HI       RW    [22:0] target block, high bits
0x0290   CMD_ISSUE          WO    [5:0] channel, [8] NEXT_VISIT; places the command
                                  in the channel's pending slot, replacing a pending
                                  one; SLVERR if the channel is not enabled or uses
                                  hardware loops
=======  =================  ====  ====================================================

Loop engine
~~~~~~~~~~~

====================  ===============  ====  ========================================
Offset                Name             Type  Fields
====================  ===============  ====  ========================================
0x0294                LOOP_MODE        WO    [5:0] channel, [8] HW (1 hardware
                                             loops, 0 software loops); the B
                                             response waits for the correlator's
                                             answer; SLVERR if the channel is not
                                             enabled or already has a mode change
                                             pending. The answer waits only while
                                             the scheduler takes a channel's
                                             pending entries for a visit, at most
                                             14 cycles, so BVALID rises 5 to 19
                                             core cycles after the later of the
                                             AW and W handshakes. STOP does not
                                             hold it, and a change accepted while
                                             STOP is set applies at the channel's
                                             next visit.
0x0A00 + 0x20p + 4k   PROFILE_p_WORDk  RW    word ``k`` (0 to 7) of loop profile
                                             ``p`` (0 to 7), reset to zero
====================  ===============  ====  ========================================

Profile words (gains are 16-bit fields, mantissa in bits 9:0 and shift in
bits 15:10 of the field; the loop engine specification gives the
arithmetic and how software computes the values):

====  ======  ===============  ==================================================
Word  Bits    Field            Meaning
====  ======  ===============  ==================================================
0     15:0    K1               PLL proportional gain
0     31:16   K2               PLL gain into the frequency integrator
1     15:0    K3               PLL gain into the acceleration integrator, 0 for
                               a second-order PLL
1     31:16   KF               FLL gain, 0 for no FLL assistance
2     15:0    C1               DLL proportional gain
2     31:16   C2               DLL integrator gain, 0 for a first-order DLL
3     23:0    A.m              carrier-aiding ratio mantissa
3     29:24   A.s              carrier-aiding ratio shift, 8 to 63
4     2:0     tap_shift        right shift of the tap values, 0 to 7
4     7:3     bit_period       bit period in code periods, 2 to 20, 0 for no
                               bit synchronization. A channel whose
                               ``int_periods`` does not divide it gets no
                               bit synchronization.
4     11:8    sync_threshold   histogram count that decides bit sync
4     14:12   cn0_window       log2 of the C/N0 window in loop updates, before
                               the extension of ``cn0_extend``
4     17:15   lock_shift       PLL lock filter shift
4     23:18   lock_fraction    PLL lock threshold in 1/64
4     24      fll_wide         FLL angle over the whole cycle
4     25      fll_gate         FLL only while the PLL lock flag is clear
4     28:26   fll_window       log2 of the FLL window in update pairs, 0, 2, 3
                               or 4. A write of 1 acts as 2, one of 5 to 7
                               as 4.
4     29      cn0_extend       C/N0 window longer for integrations of fewer
                               than 8 periods
5     15:0    t_offset         ``-10 log10 T`` in 1/256 dB, signed
5     23:16   cn0_threshold    code lock threshold, dB-Hz
5     27:24   cn0_hysteresis   code lock hysteresis, dB
====  ======  ===============  ==================================================

Other bits and words 6 and 7 are stored and read back but not used.

A loop-mode change applies at the channel's next visit, which is a block
boundary. It advances the channel's generation like a commit and is
reported by an event record (code 11). The loop engine reads the profiles
directly, and a channel selects its profile with ``loop_profile`` in its
configuration word.

Rings
~~~~~

Ring ``r`` (0 dumps, 1 measurements, 2 events, 3 snapshot) has its
registers at ``0x0300 + 0x20*r``, so the snapshot ring's are at 0x0360 to
0x037C.

=======  =============  ====  ========================================================
Offset   Name           Type  Fields
=======  =============  ====  ========================================================
+0x00    BASE_LO        RW    base address bits 31..6 (bits 5..0 read as zero)
+0x04    BASE_HI        RW    [7:0] base address bits 39..32
+0x08    SIZE           RW    [16:0] number of records, 2 to 65,536
+0x0C    READ_INDEX     RW    [15:0] next record software will read
+0x10    WRITE_INDEX    RO    [15:0] next record the engine will complete
+0x14    CTRL           RW    [0] ENABLE, [1] HALTED (RO); writing ENABLE 1
                              restarts the ring at WRITE_INDEX and clears HALTED
+0x18    DROPS          CNT   records dropped for this ring
+0x1C    SEQUENCE       RO    next sequence number for this ring
=======  =============  ====  ========================================================

A ring is full when one more record would make the write position equal
READ_INDEX, so a ring of ``SIZE`` holds ``SIZE - 1`` records. BASE and SIZE
may be written only while ENABLE is 0, and a write to them while the ring
is enabled gets SLVERR. Writing ENABLE 0 stops an enabled ring, and
writing ENABLE 1 to an enabled ring gets SLVERR. An error response clears
ENABLE and sets HALTED.

Every record offered to a ring takes the next sequence number, also when
it is dropped, so a drop leaves a gap. A record is dropped when its ring
is disabled, halted or full, or when the record queue (128 records) is
full. DROPS counts every drop of its ring. QUEUE_DROPS counts only the
drops that the queue caused. Records still queued when a ring is disabled
or halted are dropped and counted. Bursts already issued complete on the
bus, but their responses neither advance the ring nor halt it again, and
they are counted in DROPS. WRITE_INDEX thus stays at the disable or at the
failed record, and for each ring the records offered equal the WRITE_INDEX
advances plus DROPS plus the failed records. If a ring is enabled with
WRITE_INDEX at or above SIZE (software made it smaller), it restarts at
0. A sequence counter restarts at 0 when its ring is enabled.

The snapshot ring follows every rule above, and it counts sequence numbers
like the others, but its records are raw snapshot words with no header (see
`Records`_). A dump offers 128 records, so a ring of at least 129 records
(or a READ_INDEX that software keeps moving) takes a whole dump. Record
``j`` of a dump is at ring index ``(W + j) mod SIZE``, where ``W`` is
WRITE_INDEX at the DUMP.

Signal table
~~~~~~~~~~~~

Entry ``e`` (0 to 7) has its registers at ``0x0400 + 0x20*e``.

=======  ============  ====  =========================================================
Offset   Name          Type  Fields
=======  ============  ====  =========================================================
+0x00    CTRL          RW    [0] MEM_CODE, [7:4] BOC_K, [8] BOC_COS
+0x04    LENGTH        RW    [23:0] code length in chips, at least 64
+0x08    LFSR1_LENGTH  RW    [5:0] register 1 length, 1 to 32
+0x0C    LFSR1_TAPS    RW    register 1 taps
+0x10    LFSR1_RELOAD  RW    [23:0] register 1 reload count, 0 for none
+0x14    LFSR2_LENGTH  RW    [5:0] register 2 length, 0 to 32
+0x18    LFSR2_TAPS    RW    register 2 taps
+0x1C    LFSR2_RELOAD  RW    [23:0] register 2 reload count, 0 for none
=======  ============  ====  =========================================================

Channel status
~~~~~~~~~~~~~~

=================  ==============  ====  =============================================
Offset             Name            Type  Fields
=================  ==============  ====  =============================================
0x0800 + 4c        CHAN_STATUS_c   RO    [0] enabled, [1] error, [2] commit pending,
                                         [3] command pending, [4] hardware loops,
                                         [15:8] generation
=================  ==============  ====  =============================================

The commit-pending bit is set when the correlator takes the commit, before
the B response of the COMMIT write, and stays set until the commit is
applied, refused late or cancelled. An applied commit clears it in the same
cycle as it advances the generation and changes the enabled bit, so every
read returns either the pending commit or its outcome. A late commit clears
it at the visit that refuses it, and COMMIT_CANCEL clears it before the B
response of its write. A front-end restart clears it when the restart is
handled.

The command-pending bit shows a host NCO command and a loop-engine command
alike. It is set from the write into the channel's pending slot until the
visit that applies, cancels or drops the command, and a front-end restart
clears it.

Code memory
~~~~~~~~~~~

The 128 Kbit code memory is mapped at 0x4000 to 0x7FFF. Bit ``x`` is bit
``x mod 32`` of the register at ``0x4000 + 4*(x / 32)``. Writes honour
byte strobes, and a write with every strobe clear completes with OKAY.
Each write is a read-modify-write of a 256-bit word, done when tracking
does not need the memory. A read waiting together with a write goes
first.

Acquisition engine
~~~~~~~~~~~~~~~~~~

The acquisition registers sit at 0x0B00 to 0x0BFF. The host passes every
read and write in this window to the engine's register port, with the word
offset inside the window (byte address bits 7:2, so 0x0B04 is offset 1)
as the address, and answers the AXI4-Lite access with the data and
response that the engine returns. A write with a strobe clear gets SLVERR
from the host and does not reach the engine. The engine takes one access
at a time and answers it two or three core cycles after it takes it. When
a read and a write of the window wait together, the read is passed first.
Its operation is described in the acquisition document.

=======  ==================  ====  ===================================================
Offset   Name                Type  Fields
=======  ==================  ====  ===================================================
0x0B00   CAPTURE_BLOCK_LO    RW    capture start block ``B``, low half
0x0B04   CAPTURE_BLOCK_HI    RW    [22:0] high bits of ``B``
0x0B08   CAPTURE_CFG         RW    [4:0] decimation ``D`` (1 to 31), [10:8] shift ``k``
0x0B0C   CAPTURE_CTRL        WO    [0] ARM, [1] CANCEL, [2] DUMP; ARM gets SLVERR
                                   while a capture is armed or running, while a
                                   search is busy, while a dump runs, or with ``D``
                                   zero; DUMP starts a snapshot dump and gets
                                   SLVERR without a valid snapshot, while a
                                   capture is armed or running, while a search is
                                   busy or while a dump runs; a write with both
                                   ARM and DUMP gets SLVERR and starts neither;
                                   CANCEL ends an armed or running capture without
                                   an event and wins over ARM and DUMP in the same
                                   write
0x0B10   ACQ_STATUS          RO    [0] ARMED, [1] CAPTURING, [2] SNAPSHOT_VALID,
                                   [3] BUSY (search), [4] DONE (the last search
                                   ended normally), [5] ABORTED (it was aborted),
                                   [6] DUMPING (from the DUMP until its
                                   snapshot-dumped event is made),
                                   [10:8] capture outcome (see below),
                                   [21:16] codes finished by the current or last
                                   search
0x0B14   SNAPSHOT_INDEX_LO   RO    start sample index ``512 B`` of the armed or
                                   captured snapshot, low half
0x0B18   SNAPSHOT_INDEX_HI   RO    high half
0x0B20   FIRST_BIN           RW    [23:0] ``F0``
0x0B24   BIN_STEP            RW    [23:0] ``FSTEP``
0x0B28   SEARCH_CFG          RW    [6:0] bins (1 to 64), [13:8] codes (1 to 32),
                                   [16] SEGMENT, [29:24] segments ``G`` (1 to 63)
0x0B2C   CODE_RATE           RW    code rate ``R``, 2^-32 chip per full-rate sample
0x0B30   WINDOW_INDEX        RW    [23:0] chip index of the window start ``Q``
0x0B34   WINDOW_FRAC         RW    fraction of ``Q``, 2^-32 chip
0x0B38   SEARCH_CTRL         WO    [0] START, [1] ABORT; START gets SLVERR while a
                                   search is busy, while a capture is armed or
                                   running, while a dump runs, without a valid
                                   snapshot, with bins or
                                   codes out of range or with a zero rate, and
                                   with SEGMENT set unless the segment rules below
                                   hold; ABORT wins over START in the same write
                                   and is ignored when no search runs
0x0B3C   SEARCH_CYCLES       RO    core cycles from START to the end of the search
0x0B40   CODE_SELECT         RW    [4:0] code table entry for the next four registers
0x0B44   CODE_SIGNAL         RW    [2:0] signal table entry of the selected code
0x0B48   CODE_LFSR1_INIT     RW    register 1 initial state of the selected code
0x0B4C   CODE_LFSR2_INIT     RW    register 2 initial state of the selected code
0x0B50   CODE_MEM_BASE       RW    [8:0] memory-code base of the selected code
0x0B60   RESULT_SELECT       RW    [4:0] code whose result the next registers show
0x0B64   RESULT_INFO         RO    [2:0] peak count, [8] overflow, [16] the code was
                                   finished by the last search
0x0B68   RESULT_NOISE        RO    noise floor ``floor(T / N)``, the mean
                                   cell value of the code's search
0x0B70   RESULT_PEAKp_VALUE  RO    cell value of peak ``p`` (0 to 3)
         (0x0B70 + 8p)
0x0B74   RESULT_PEAKp_CELL   RO    [15:0] lag of peak ``p`` (its hypothesis
                                   ``h`` in a segment search), [21:16] its bin
         (0x0B74 + 8p)
=======  ==================  ====  ===================================================

Other offsets in the window get DECERR. A write to a read-only register
gets SLVERR, and a read of a write-only register returns zero. The code
table and the settings are reset to zero. A search uses code table entries
0 to codes - 1 in order, and code ``c`` has its result at RESULT_SELECT
``c``. Results stay until the same code is searched again, and
RESULT_INFO[16] tells whether they belong to the last search. Peak fields
above the peak count read as zero. Cell values, lags, bins and the noise
floor are defined in the acquisition document.

A running search keeps FIRST_BIN, BIN_STEP, SEARCH_CFG, CODE_RATE,
WINDOW_INDEX, WINDOW_FRAC and the decimation ``D`` of CAPTURE_CFG as they
were at its START. It reads a code's table entry when it prepares that
code's replica frame, which a standard search does once for each code and
a segment search once for each slice. Writes to these registers and to the
code table are answered OKAY while a search runs.

A START with SEGMENT set runs a segment search of code table entry 0 over
``G`` segments from ``Q`` with rate ``R``, and gives one result, that of
code 0. It gets SLVERR unless the codes field is 1, ``G`` is 1 to 63, the
signal table entry of code 0 is a memory code of at least 2,048 chips and
the chip index of ``Q`` is below that code's length. The check sees every
earlier write to the window and the code table, and the signal table as it
stood two core cycles before the START reached the engine. The engine copies
the code length in that same cycle, and the segment search runs on the copy,
so a signal-table write that lands in the last two cycles before the START
is seen by neither the check nor the search, and a write during the search
does not change its slices. A standard search takes each code's signal-table
entry as it stands when that code's replica frame is prepared.

An ABORT stops the issue of frames at once, but the frames already in the
pipeline still pass through it. A code whose last frame was among them is
therefore finished, with its result and its result event. The search-ended
event with the aborted flag follows, and BUSY falls when it is made. That
happens at most 6,400 core cycles after the ABORT is answered, plus any
time that the engine's event records wait for the record writer, and a
START in that time gets SLVERR.

The capture outcome codes are 0 none since the last ARM, 1 complete, 2
aborted on a word-index gap, 3 refused as late, 4 cancelled by CANCEL, 5
cancelled by a front-end restart and 6 aborted because words came faster
than one per eight core cycles. A new ARM clears SNAPSHOT_VALID. A search
and a capture never run together, so the snapshot cannot change under a
search. A front-end restart does not stop a running search.

A DUMP copies the valid snapshot to the snapshot ring as 128 records and
ends with a snapshot-dumped event (code 17) in the event ring. DUMPING is
set from the DUMP until that event is made, and while it is set ARM, DUMP
and START get SLVERR, so the snapshot cannot change under a dump. A
front-end restart does not stop a dump, and a core reset ends it with no
event. The dump itself is described in the acquisition document.

Channel configuration
---------------------

The channel configuration word is 256 bits, staged in STAGE_CFG0..7.

=========  ============  ===========================================================
Bits       Field         Meaning
=========  ============  ===========================================================
2:0        signal        signal table entry
10:3       int_periods   code periods per integration ``N``, 1 to 255
60:11      tap_offset    five signed 10-bit tap offsets in 1/256 chip, tap 0 in
                         bits 20:11, tap 4 in bits 60:51
92:61      lfsr1_init    register 1 initial state
124:93     lfsr2_init    register 2 initial state
133:125    mem_base      memory-code base, a 256-bit word address
136:134    loop_profile  loop profile (loop engine)
137        loop_mode     0 software loops, 1 hardware loops
255:138    reserved      write zero
=========  ============  ===========================================================

Interrupts
----------

IRQ_STATUS bits are set by their events and cleared by writing 1.
``irq_o[k]`` is the OR of the enabled status bits of its group.

====  ===============  ======  ====================================================
Bit   Name             irq_o   Set when
====  ===============  ======  ====================================================
0     DUMP_RING        0       the dump ring's WRITE_INDEX advances
1     MEAS_RING        0       the measurement ring's WRITE_INDEX advances
2     EVENT_RING       0       the event ring's WRITE_INDEX advances
3     SNAPSHOT_RING    0       the snapshot ring's WRITE_INDEX advances
8     ACQ_DONE         1       an acquisition search ends, normally or aborted
                               (with its search-ended event)
16    TIME_MARK        2       a time mark is captured
24    FIFO_DROP        3       the crossing drops a word while running
25    SLOT_BUSY        3       a block is lost because its ring slot was busy
26    CHANNEL_ERROR    3       a channel is disabled by an error, a front-end
                               restart included (when the correlator handles the
                               restart, and only if a channel was enabled)
27    RING_HALTED      3       an AXI4 error response halts a ring
28    RECORD_DROP      3       a record is dropped for any reason
29    FE_RESTART       3       the front-end domain restarted its sample count
30    MARK_OVERRUN     3       a time mark is lost to an overrun
====  ===============  ======  ====================================================

Record writer
-------------

Records reach the writer through an arbiter with three ports. Port 0 is
the loop engine, which passes on every record of the correlator, port 1 is
the acquisition engine with its event records, and port 2 is the
acquisition engine's snapshot dump. The arbiter serves ports 0 and 1 round
robin, one whole record at a time, starting after the port it served last.
A port that holds a record valid thus waits for at most one record of the
other port, and neither port can starve the other. Port 2 has the lowest
priority and is granted only in a cycle in which neither port 0 nor port 1
holds a valid record. Every record is one burst, so the snapshot port can
only take a turn at a record boundary. The arbiter registers its output,
which adds one cycle.

The writer answers every snapshot record back to the acquisition engine,
as written when its B response is OKAY and as not written when it is
dropped, cancelled or failed. A snapshot record is unanswered from its
grant at the arbiter until that answer, and the engine keeps at most 8
unanswered. So at least 8 of the 16 outstanding bursts and 120 of the 128
queue entries are always left for tracking records, and no more than 8
snapshot records can stand ahead of them in the queue. With 8 bursts in
flight and the 1 µs write round trip, the writer still completes 8 records
a microsecond, so the 128 records of one block take about 16 µs plus one
round trip for the snapshot records ahead of them, well inside the 50 µs
measurement-record target. The top-level test ``acq_dump_load`` measured
24.08 µs at worst with 64 channels while dumps ran back to back.

The writer takes a record with a valid/ready handshake into an input
register. In the next cycle the record is accepted or dropped by the rules
of `Rings`_, and an accepted record waits in a buffer of four records until
it is written into the record queue. Ready falls only while the buffer and
the input register together hold four records. A full record queue or a
full ring never lowers ready, because such a record is taken and then
dropped and counted, so a slow memory costs records and never stalls a
producer. The queue RAM has one port, which the W channel reads at most
twice in any four cycles, so the buffer always gets at least two of every
four cycles and its oldest record reaches the queue within four cycles.

======================================================  ==========================
Writer input                                            Figure
======================================================  ==========================
records taken back to back from an empty buffer         4
sustained rate that ready never limits for long         one record every 3 cycles
longest run of cycles with ready low                    4
ready during a core reset and in the first cycle after  low
it
======================================================  ==========================

For example, a producer that offers a record in every cycle gets four in,
then sees ready low for up to four cycles whenever the buffer fills, and
settles at the writer's rate. The longest-run figure is checked by an
assertion in the writer on every test.

Records
-------

Every record is 64 bytes, written as one burst of eight 64-bit beats,
beat 0 at the lowest address. Ring ``r``'s record ``j`` is at
``BASE + 64*j``. Each ring counts its records with a 32-bit sequence
number, and a dropped record leaves a gap in it.

Records of the snapshot ring have no header and are described at the end
of this section. In every other ring, beat 0 is the header of the record:

=========  ============  ===========================================================
Bits       Field         Meaning
=========  ============  ===========================================================
7:0        type          1 dump, 2 measurement, 3 event
13:8       channel       channel (0 where no channel applies)
23:16      flags         per record type
31:24      generation    channel generation
63:32      sequence      ring sequence number
=========  ============  ===========================================================

Dump record:

=====  =======================================================================
Beat   Contents
=====  =======================================================================
1      sample index of the integration boundary (or of the commit block's
       first sample for a truncated dump)
2..6   tap 0..4: [31:0] I, [63:32] Q, each the 28-bit accumulator
       sign-extended
7      [15:0] period index, [31:16] carrier phase error, [47:32] code
       error, [63:48] frequency error (see below)
=====  =======================================================================

The loop results in beat 7 come from the loop engine and are zero for a
software-loop channel and for a dump that takes the loop engine's short
path (flags bit 0 or bit 2 set).

=======  ================================================================
Bits     Field
=======  ================================================================
31:16    Costas phase error of the prompt, signed, 2^-16 cycle
47:32    normalized early-minus-late error of taps 1 and 3, signed, 2^-14
63:48    FLL phase advance per integration over the FLL window, signed,
         2^-16 cycle, zero except on the dump that ends a window
=======  ================================================================

Measurement record:

=====  =======================================================================
Beat   Contents
=====  =======================================================================
1      latch sample index
2      carrier phase
3      [31:0] carrier rate, [63:32] code rate
4      [31:0] code fraction, [55:32] code chip index
5      [15:0] period index, [23:16] int_count
6      loop status (see below)
7      zero
=====  =======================================================================

Beat 6 is the loop status of a hardware-loop channel after every item
ahead of the measurement, that is after the dump of the same visit. It is
zero for a software-loop channel.

=======  ================================================================
Bits     Field
=======  ================================================================
15:0     C/N0 estimate, unsigned, 1/256 dB-Hz (0 until the first window
         closes)
16       PLL lock
17       code lock
18       bit synchronization
19       last data bit (1 for a negative prompt sum)
20       last data bit valid (no short-path dump inside the bit)
21       FLL reference valid
31:24    data bits decoded, modulo 256
36:32    bit position of the last dump's boundary
44:40    bit edge position
63:45    zero
=======  ================================================================

Event record (flags bit 0: late, used by code 4 only; bit 1: caused by a
front-end restart). Every event carries the channel's generation at the
moment of the event. Where the table gives no detail, beat 3 is zero.

=====  =======================================================================
Beat   Contents
=====  =======================================================================
1      block index the event belongs to
2      [7:0] event code
3      detail, per code
4..7   zero
=====  =======================================================================

====  =====================  ==================================================
Code  Event                  Block and detail
====  =====================  ==================================================
1     commit applied         target block; detail [0] START
2     commit refused, late   block of the visit that found it late
3     commit cancelled       block 0; by COMMIT_CANCEL or a front-end restart
4     command applied        block it took effect in; late flag if late
5     command stale          block of the visit that dropped it
6     command cancelled      block of the visit, or 0 on a front-end restart
7     block lost             the lost block
8     channel error          block of the second boundary
9     front-end restart      0; detail: channels stopped (bit per channel);
                             beat 4 bit 0: the epoch schedule was switched off
11    loop mode changed      block it applied in; detail [0] new mode. With the
                             front-end flag: a pending change cancelled by a
                             front-end restart, block 0, detail [0] the mode
                             that was requested
====  =====================  ==================================================

Code 10 is reserved.

The acquisition engine writes its own events to the event ring, with
channel 0 and generation 0:

====  =====================  ==================================================
Code  Event                  Block and detail
====  =====================  ==================================================
12    acquisition result     snapshot start block ``B``; detail [4:0] code,
                             [10:8] peak count, [16] overflow, [63:32] noise
                             floor; beats 4 to 7 hold peaks 0 to 3 as [31:0]
                             cell value, [47:32] lag (hypothesis in a
                             segment search), [53:48] bin (zero above the
                             peak count)
13    search ended           ``B``; detail [5:0] codes finished, [8] aborted;
                             beat 4 the SEARCH_CYCLES value
14    capture aborted        block of the word that ended it; detail the index
                             of that word (a gap, or a word that found the
                             capture FIFO full)
15    capture refused, late  ``B``; detail the index of the first word past
                             word ``64 B``
16    capture cancelled      ``B``; front-end flag set
17    snapshot dumped        ``B``; detail [7:0] records written (B response
                             OKAY, 0 to 128), [15:8] records not written
                             (dropped, cancelled or failed)
====  =====================  ==================================================

A search gives one result event per finished code, in code order, and then
its search-ended event. The engine's ``done_o`` pulse, which sets
ACQ_DONE, comes when the search-ended event is made, so the interrupt can
come before that event reaches the event ring.

The snapshot-dumped event is made only when every record of the dump has
been answered by the writer, so when software finds it in the event ring,
every written record of the dump is already in memory. The two counts in
its detail always add up to 128.

Snapshot records carry 64 bytes of the snapshot RAM and nothing else.
Record ``j`` of a dump (0 to 127) holds snapshot words ``16j`` to
``16j + 15``, with word ``16j + k`` at byte offset ``4k`` of the record,
little endian. Word ``16j + k`` is thus bits ``32*(k mod 2) + 31`` to
``32*(k mod 2)`` of beat ``k / 2`` (rounded down). The writer does not put
a sequence number into these records, although the ring counts them like
any other. A dump that does not wrap the ring therefore lays the snapshot
down as an image of the snapshot RAM, in which point ``m`` is byte ``m``
with its I code in the upper four bits (see the acquisition document).
For example, point 4,100 is byte 4 of record 64, the low byte of word
1,025.

Ordering and shared resources
-----------------------------

* Records of one ring reach memory in sequence order, and WRITE_INDEX
  advances only after the B response of each record, in order. Records of
  different rings are not ordered against each other.
* Within a visit the correlator emits at most a truncated dump, one dump,
  one measurement and then its events, in that order. The events of a
  visit come in the order commit refused late, command cancelled, commit
  applied, loop mode changed, command stale, command applied, channel
  error. After the last visit of a lost block comes its block-lost event
  (channel 0, generation 0). A front-end restart gives its commit cancels
  in ascending channel order, then its command cancels, then its loop-mode
  cancels, then the restart event, all with the front-end flag. Cancels
  written by software (COMMIT_CANCEL) and stale loop commands are reported
  between visits, and wait while STOP is set.
* A loop-mode change and a visit of the same channel: a change accepted
  before the correlator reads that channel's pending entries for block
  ``b`` applies at ``b``, otherwise at the channel's next visit. A commit
  applied at the same visit applies first, so the requested mode wins and
  the generation advances twice.
* A commit and a visit of the same channel: a commit accepted before the
  correlator reads that channel's pending entry for block ``b`` applies at
  ``b`` if its target is ``b``. If the target is already behind, the commit
  is refused late. Software should commit at least two blocks ahead.
* A host NCO command and a visit of the same channel: the command applies
  at its target block if it was accepted before the visit of that block
  started; otherwise it applies late at the next visit, reported. A visit
  starts when the correlator reads the channel's pending entries, which
  can be up to one visit (about 64 core cycles) before the visit streams.
  A commit for a disabled channel counts if it was accepted before the
  scheduler passed that channel in the block.
* A host NCO command and a commit applied to the same channel: a command
  accepted before the visit reads the pending entries is cancelled by the
  commit. A command accepted after the visit has advanced the generation
  carries the new generation and applies normally. A command accepted in
  the few cycles between the two carries the old generation and is dropped
  as stale at the channel's next visit. Software that commits a channel
  should not issue commands to it until the commit-applied event.
* A code-memory write under a running channel takes effect at a word
  boundary that software cannot predict, so a running memory code must
  not be rewritten. The order between such a write and tracking reads is
  free.
* A signal-table write takes effect at some visit after the B response.
  Software changes an entry only while no enabled channel uses it.
* A profile write takes effect at a dump that software cannot predict, and
  one loop update may use some words from before the write and some from
  after it. Software changes a profile only while no hardware-loop channel
  uses it.
* A write to the pulse settings takes effect as a whole at the next
  accepted sample after it arrives in the front-end domain.
