Specification
=============

This document gives every rule of the tracking path that a bit-exact
reference model needs: sample format, block and index rules, the carrier
NCO and its sine and cosine table, the code NCO and code generator, the
taps, integration and dumps, measurement latches, NCO commands, commits,
loop modes and the items sent to the loop engine.
What is seen at the ports and registers, and the record layouts, are in
the interface document (``interface.rst``).

Samples, words and blocks
-------------------------

Every sample accepted on the front-end port (``fe_valid_i`` high at a
rising edge of ``fe_clk_i``) gets an index, counted from zero after the
front-end reset is released. Each 4-bit component is a two's-complement
code ``c`` that stands for the level ``2c+1``, so levels run from -15 to
+15 in steps of two.

Eight consecutive samples form a word. Word ``w`` holds samples ``8w`` to
``8w+7``, and sample ``8w+j`` is lane ``j`` of the word. Block ``b`` holds
words ``64b`` to ``64b+63``, that is samples ``512b`` to ``512b+511``.
Inside a block, sample offset ``s`` (0 to 511) is group ``g = s / 8`` and
lane ``i = s mod 8``.

A block is ready when all 64 of its words reached the sample ring. A block
that misses any word is lost. Lost blocks are never correlated, but every
enabled channel is still visited for them so that its NCOs and code state
advance through the block (see `Lost blocks`_).

After a core reset the first block whose word 0 arrives is the first block
processed. Words before it are discarded without a report. After a
front-end reset the sample index restarts at zero and block 0 is expected.

Carrier NCO
-----------

The carrier phase ``PHI`` is a 64-bit unsigned number in units of
2^-32 cycle (32 bits of whole cycles, 32 bits of fraction). The carrier
rate ``F`` is a signed 32-bit number in units of 2^-32 cycle per sample.
The phase for sample ``n`` of a visit is ``PHI(n) = PHI(0) + n*F``, modulo
2^64, with ``F`` sign-extended. ``PHI(0)`` is the phase at the first
sample of the block. After the visit the stored phase is ``PHI(512)``, so
a phase after any number of visits equals uninterrupted accumulation.

Sine and cosine come from a table of 32 entries. Its index adds a dither
to the phase that depends only on the sample's offset ``s`` in its block
(0 to 511) and on the block's index ``b`` (the index of its first sample
divided by 512). With ``R(x)`` the nine bits of ``x`` in reverse order
(bit ``j`` of ``R(x)`` is bit ``8-j`` of ``x``), the dither is

``D(s, b) = R(s) XOR R((91*c) mod 512)``, with ``c = b XOR ((b >> 2) AND 3)``

and the index is the top five bits of a 12-bit sum:

``k = ((PHI[31:20] + D(s, b)) mod 2^12) >> 7``

For example, in block 0 lane 1 of group 0 (``s = 1``) has ``D = 256``, so
its index is ``PHI[31:27] + 2`` modulo 32, and lane 0 of group 1
(``s = 8``) has ``D = 32``. Blocks 0 to 3 have ``c = b``. In block 1 the
second term is ``R(91) = 436``, so ``s = 0`` has ``D = 436`` and ``s = 1``
has ``D = 180``. In block 6, ``c = 6 XOR 1 = 7`` and
``91*7 mod 512 = 125``, so the second term is ``R(125) = 380``, ``s = 1``
has ``D = 124``, and at ``PHI[31:20] = 0`` the index of ``s = 0`` is 2.

The dither spreads evenly over four table steps (1/8 cycle). Any 2^m
consecutive offsets that start at a multiple of 2^m take 2^m evenly spaced
dither values, so the phase error of the table averages out within an
integration, including at a carrier offset of zero. The second term
changes the pattern from block to block. Without it a carrier whose phase
advances by a multiple of a quarter cycle per block (``F`` a multiple of
2^32/2048, every 1 kHz at 2.048 Msps) would meet the same pairs of phase
and dither in every block, and the table's error would not average out.

The XOR that forms ``c`` reorders the block terms within each run of four
blocks (a millisecond at 2.048 Msps), differently from one run to the
next. With ``c = b`` the terms repeat in the same order every four
blocks, and with satellites a few hertz apart the table's error, as seen
through another satellite's code, stays nearly the same from one
millisecond to the next near zero offset. The PLL then takes it for phase
error inside its band. Both the XOR and the multiply by 91 are
one-to-one on nine bits, so any 512 consecutive blocks still take every
block term once.

=====  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===
k      0    1    2    3    4    5    6    7    8    9    10   11   12   13   14   15
=====  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===
COS    2    3    3    2    3    2    2    1    1    0    0    -1   -1   -2   -2   -3
SIN    -1   0    0    1    1    2    2    3    2    3    3    2    3    2    2    1
=====  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===

=====  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===
k      16   17   18   19   20   21   22   23   24   25   26   27   28   29   30   31
=====  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===
COS    -2   -3   -3   -2   -3   -2   -2   -1   -1   0    0    1    1    2    2    3
SIN    1    0    0    -1   -1   -2   -2   -3   -2   -3   -3   -2   -3   -2   -2   -1
=====  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===  ===

Entry ``k + 8`` is entry ``k`` turned by a quarter cycle
(``COS[k+8] = -SIN[k]``, ``SIN[k+8] = COS[k]``, indices modulo 32). The
entries are not samples of a sine. At a phase of exactly ``k/32`` cycle
the dither spreads the index evenly over entries ``k`` to ``k+3``, and the
table is chosen so that their sum points at that phase. Each such sum
lies within 0.95 degrees of it and has a length of 10 to 11.3 (for
``k = 1`` it is (11, 2), at 10.3 degrees against 11.25). Averaged
over the dither, the replica at a fixed phase is then within 1.06 degrees
of ``PHI`` (0.54 degrees rms), its slope against the phase stays between
0.82 and 1.06, and its length varies by 2.5% rms. The length matters as
much as the angle, because at a carrier offset of a few hertz a change of
the length from one integration to the next is taken for noise by the
C/N0 estimate. Against an exact replica the table loses 0.39 dB of
signal-to-noise ratio when the phase sweeps evenly through the cycle,
which is the loss to use for a prompt's C/N0, and 0.24 to 0.51 dB at a
fixed phase (``make dither-study``).

A sample with levels ``LI`` and ``LQ`` is wiped off as

* ``WI = LI*COS[k] + LQ*SIN[k]``
* ``WQ = LQ*COS[k] - LI*SIN[k]``

which multiplies it by ``COS[k] - j SIN[k]``, a replica of
``exp(-j theta)`` with ``theta = 2 pi PHI / 2^32``. ``WI`` and ``WQ`` lie
in -60 to +60. A signal at a Doppler of ``+fd`` Hz is tracked with
``F = round(fd / fs * 2^32)``, where ``fs`` is the sample rate.

Code NCO
--------

The prompt code phase ``P`` is a chip index ``P_INT`` (24 bits) and a
fraction ``P_FRAC`` (32 bits, units of 2^-32 chip). The code rate ``R`` is
an unsigned 32-bit number in units of 2^-32 chip per sample, so every rate
is below one chip per sample. For sample ``n`` of a visit the phase is
``P(n) = P(0) + n*R``. Because ``R`` is below one chip, ``P_INT`` grows by
at most one per sample. When it reaches the signal's code length ``L``,
it wraps to zero at that sample, and that sample holds a code epoch. The
code length must be at least 64 chips, so a group of eight samples holds
at most one code epoch.

The phase at sample ``n`` is always the phase after any wrap at ``n``.
Sample ``n`` holds a code epoch when the step from sample ``n-1`` wrapped,
that is when ``P(n-1) + R`` reached ``L`` chips, with ``R`` the rate in
force for sample ``n-1``. For sample 0 of a block this is decided with the
previous block's rate, so a rate change at the block boundary does not
move an epoch. For sample 0 of a commit's target block there is no
previous sample in the track, and sample 0 holds an epoch when
``P_INT(0) = 0`` and ``P_FRAC(0) < R``, with ``R`` the committed code
rate. A commit of a continuous track thus reproduces it exactly.

Tap offsets
-----------

Each channel has five taps, numbered 0 to 4, with signed 10-bit offsets
``D_t`` in units of 1/256 chip, configured per channel. Offsets must lie in
-256 to +256 (one chip either way). The usual set is very early, early,
prompt, late, very late, but nothing in the hardware depends on the order.
Tap ``t`` of sample ``n`` uses the code at phase ``P(n) + D_t/256``. The
integer part of that phase, taken on the continuous chip stream, selects
the chip. A tap phase below zero or at ``L`` or above reads the previous
or next code period, because the chip stream is continuous.

Code chips
----------

A signal is defined by an entry of the eight-entry signal table, and each
channel's configuration holds the PRN-specific parts (LFSR initial states,
or the memory-code base).

**LFSR codes.** Each of the two registers is a Fibonacci LFSR of length
``N`` (1 to 32; length 0 disables the second register, which then outputs
zero). Its state is ``s[N-1:0]``, where ``s[0]`` is stage 1. The output is
``s[N-1]``. One step computes ``f = XOR of s[j] AND taps[j]`` for ``j < N``
and sets ``s = {s[N-2:0], f}``. The chip is the XOR of the two outputs.

Each register also counts its steps. When the count after a step equals
the register's reload count (a reload count of zero means never), the
register is set to its initial state instead of the shifted state and its
count to zero. At the end of a code period (after chip ``L-1``) both
registers are set to their initial states and both counts to zero. Chip 0
of a period is thus the output of the initial states.

For GPS C/A, for example, register 1 is G1 (length 10, taps ``0x204``,
initial state ``0x3FF``), register 2 is G2 (length 10, taps ``0x3A6``,
initial state chosen per PRN) and the code length is 1,023. For GPS L5
the XA register has a reload count of 8,190.

**Memory codes.** Chip ``n`` of a memory code is bit
``(256*B + n) mod 131072`` of the code memory, where ``B`` is the
channel's memory-code base (a word address). Bit ``x`` of the code memory
is bit ``x mod 32`` of the host register at ``0x4000 + 4*(x / 32)``.

**Chip sign.** A chip (or replica bit) of 0 stands for +1 and a chip of 1
for -1.

**Square BOC.** When the signal's ``boc_k`` is not zero, the replica bit
of tap ``t`` at sample ``n`` is the code chip XOR a subcarrier bit. With
the tap phase's chip index ``m`` (inside the period, 0 to ``L-1``) and
``u`` the top eight bits of its fraction, the subcarrier bit is

``((k*u + 128*c) >> 8) + (k AND m AND 1)``, modulo 2,

where ``k = boc_k`` (1 to 15 half-periods per chip) and ``c = boc_cos``
(0 for sine phasing, 1 for cosine phasing). For BOC(1,1), ``k = 2``.

Taps and accumulation
---------------------

For each group, each tap ``t`` and each lane ``i`` the replica sign
``r = +1`` or ``-1`` multiplies the wiped-off sample, and the group's
lanes are summed for ``I`` and for ``Q``. When the group holds an
integration boundary at lane ``e``, lanes below ``e`` are summed into the
closing integration and lanes ``e`` and above into the opening one.

Accumulators are 28-bit signed, one per tap and component. Each group's
partial sum is added to the accumulator and the result is clamped to
-2^27 .. 2^27-1. When the unclamped sum lies outside that range, the
integration's saturated flag is set and reported in its dump. A sum that
lands exactly on a limit does not set it. A group's partial sum never saturates on its own
(eight lanes of at most 60).

Integration and dumps
---------------------

A channel integrates ``N`` code periods (``int_periods``, 1 to 255). Its
context holds ``int_count``, the number of code epochs left up to and
including the next integration boundary (1 to ``N``), and
``period_index``, a 16-bit count of code epochs that wraps. At every code
epoch ``period_index`` increments. Then, if ``int_count`` is 1, the epoch
is an integration boundary and ``int_count`` is set to ``N``. Otherwise
``int_count`` decrements. Software sets the alignment through the
``int_count`` and ``period_index`` of a commit.

At a boundary the closing integration is dumped if the channel is
accumulating. The dump carries the accumulator values including the lanes
before the boundary, the sample index of the boundary sample, the
``period_index`` after its increment at that epoch, the channel's
generation, and the flags. Then the accumulators restart from the lanes
at and after the boundary, and the channel is accumulating. A channel that
was not accumulating (just after a commit) starts accumulating at its
first boundary and makes no dump there.

A dump belongs to the block that holds its boundary sample and is emitted
during that block's visit. One visit can hold at most one boundary. A
second boundary in one visit is a channel error: the channel is disabled
at that sample, its error flag is set, an event record reports it and the
error interrupt is raised. The first boundary's dump is still emitted, the
second makes none, and the visit makes no measurement record.

Dump flags (in the record header):

=========  ======================================================
Bit        Meaning
=========  ======================================================
0          invalid: the integration spans samples of a lost block
1          saturated: an accumulator was clamped
2          truncated: the integration was cut short by a commit
=========  ======================================================

Measurements
------------

The timebase schedules measurement epochs at ``E_k = E_0 + k*M`` for
``k = 0, 1, ...``, where ``E_0`` is the programmed start index and ``M``
the programmed period in samples, at least 512. Each block passing from
the ingest to the correlator gets at most one epoch tag:

* If the next scheduled epoch lies in the block, the block is tagged with
  its offset, and the schedule advances by ``M``.
* If the next scheduled epoch lies before the block's first sample, the
  epoch is late. The block is tagged with offset 0 and the late flag, and
  the schedule advances by ``M``. A schedule that fell far behind thus
  catches up one block at a time.
* Otherwise the block is not tagged.

For a tagged block, every channel that is enabled at the tagged sample
makes a measurement record during the block's visit: the sample index
``512b + offset``, the carrier phase ``PHI(offset)``, the carrier and code
rates in force in the block, the code phase ``P(offset)``, and the
channel's ``period_index`` and ``int_count`` as they stand at that sample
(after any code epoch at that sample). The accumulating flag is likewise
the state after that sample's epoch, so a latch on the first boundary
after a commit reports accumulating. All channels latch at one sample
index by construction. Lost blocks are tagged too, and the record then
carries the lost flag.

Measurement flags:

=========  ======================================================
Bit        Meaning
=========  ======================================================
0          late: the scheduled epoch had passed
1          lost: the block was lost
2          accumulating: the channel was accumulating at the sample
=========  ======================================================

The loop-status field (beat 6) is filled by the loop engine, as its own
specification (``loop_engine.rst``) describes.

Lost blocks
-----------

In a lost block every enabled channel is visited. Its carrier and code
NCOs and its code generator advance through the 512 samples exactly as in
a ready block, code epochs and integration boundaries included, but
nothing is accumulated. The integration that is open during the block and
the one opened by a boundary inside it are flagged invalid. Their dumps
carry whatever was accumulated outside the lost block. An integration that
closes at sample 0 of a lost block holds no sample of it and is not
flagged.

The ingest passes a lost block on, in block order, as soon as it knows
the block is lost, so a lost block can be visited before its last sample
arrives. A block lost to a busy ring slot, for example, is known at its
first word.

NCO commands
------------

An NCO command replaces a channel's carrier rate and code rate from the
first sample of a block. A host command names its target block, or asks
for the channel's next visit. A command waits in the channel's pending
slot. At the visit of block ``b``:

* a command whose target is ``b`` is applied from sample 0 of ``b``;
* a command whose target is below ``b`` is applied from sample 0 of ``b``
  and reported late;
* a next-visit command is applied at the first visit that starts after the
  command was accepted.

Every applied host command makes an event record with the block it took
effect in, so software and the reference model know exactly where the
rates changed. Commands from the loop engine are described in `Loop modes`_. A newer command for the same channel replaces a pending one.
A commit discards a pending command of its channel (reported as
cancelled). Each command carries the generation of its channel when it was
accepted, and a command whose generation no longer matches the channel's
is dropped at the first visit of its channel after it was accepted,
whatever its target, and reported as stale with that visit's block.

Commits
-------

A commit starts, stops or reprograms a channel at a target block. It
carries the channel's whole configuration word and the new track:

* code phase (``P_INT``, ``P_FRAC``) at sample 0 of the target block;
* LFSR states and step counts for chip ``P_INT - 1`` (modulo ``L``), the
  chip just behind the prompt;
* code rate, carrier rate and carrier phase at sample 0;
* ``int_count`` and ``period_index`` (alignment).

At the visit of the target block the commit is applied before anything
else of that visit:

1. If the channel was enabled and accumulating, its open integration is
   dumped flagged truncated, with the sample index of sample 0 of the
   target block, the current ``period_index``, the old generation and the
   old invalid and saturated flags. This dump does not count toward the
   one-boundary rule.
2. The configuration word is written to the channel's configuration, so
   every chip of the target block and after comes from the new code, and
   every chip before it came from the old one.
3. The channel's state is replaced by the committed track, a pending NCO
   command is discarded, the generation number increments (modulo 256),
   the loop mode becomes the committed one, a loop-init item is sent (see
   `Loop modes`_), and the channel is not accumulating until the new code's
   first integration boundary.
4. A start commit enables the channel and a stop commit disables it.
5. An event record reports the commit as applied.

A channel is visited for a block when it is enabled or has a commit whose
target is at or below the block. The channels of a block are visited in
ascending channel order, which is the order of their records in each
ring. A commit whose target block is already
behind the channel's next visit is refused and reported late, because its
code state belongs to that block. A command discarded by a commit is
reported cancelled with the channel's old generation.
Up to eight commits can be pending, at most one per channel. They are
matched by channel, so the order in which software commits does not
matter.

A stop commit still makes its truncated dump, but no measurement in its
block. A start commit makes its channel measure from the target block on.

Front-end reset
---------------

A front-end reset alone restarts the sample index at zero. The core marks
as lost the block of the last word that reached it, unless that word
completed its block or the block is already lost. Words still in the
crossing are discarded without a report. The core then handles a restart
marker in block order: every enabled channel is stopped with its error
flag set (without a truncated dump), every
pending commit, host NCO command and loop-mode change is cancelled and
reported, the measurement-epoch schedule is switched off and reported, an
event record reports the restart, and the error interrupt is raised. The
restart first waits for every command still owed by the loop engine (see
`Loop modes`_). Blocks are then accepted from index zero.

Two restarts can come so close together that the marker of the first is
still waiting in the ingest when the second arrives, for example while STOP
holds the correlator. If no block of the count between them was ready, the
two markers are merged. The correlator then handles one restart, and the
count between the two resets is abandoned. Its blocks are every block of
that count that reached the core, which are blocks 0 to ``n - 1``, the
block being filled at the second reset included. None of them is visited
or gets a block-lost event. No channel could run in them anyway, because
every commit and command written before the merged marker is handled is
cancelled by it. Each of them is still counted in BLOCKS_LOST, so BLOCKS_LOST
minus the block-lost events read gives ``n``. When more than two restarts
merge, only the total of their abandoned blocks is known. If a block of the
count between two restarts was ready, both markers are handled and every
lost block of that count is reported. Merging keeps the ingest's event queue
bounded however many restarts come while the correlator is held.

For example, with STOP set the four ring slots hold ready blocks, so every
later block is lost. A restart in block 7 and a second one in block 3 of
the new count give block-lost events up to block 7 of the old count, one
restart event, and block-lost events from block 0 of the newest count.
BLOCKS_LOST grows by four more than the events show, for blocks 0 to 3 of
the abandoned count.

Loop modes
----------

Each channel runs in software loops (mode 0) or hardware loops (mode 1).
In software loops the host closes the loops with NCO commands, and the
channel's dumps pass through the loop engine with zero loop results. In
hardware loops the loop engine turns each of the channel's dumps into the
NCO command for the channel's next block, and host NCO commands to the
channel are refused. A commit sets the mode from the ``loop_mode`` field of
its configuration word. LOOP_MODE changes it without a commit.

Loop-mode changes
~~~~~~~~~~~~~~~~~

A mode change is refused if the channel is not enabled or already has a
change pending. An accepted change waits in the channel and applies at the
channel's next visit, which is the visit of the next block. A channel with a
change pending is visited for that block even if it has been disabled since
the change was accepted. A change accepted before the correlator reads the
channel's pending entries for block ``b`` applies at ``b``. At that visit,
after the visit's commit if there is one:

1. the loop mode becomes the requested one;
2. the generation increments (modulo 256);
3. a change to hardware loops sends a loop-init item with the rates in
   force for the block;
4. an event record (code 11) reports the change with the visit's block, the
   new generation and the new mode in detail bit 0.

The whole block of that visit runs in the new mode, so its dump and its
measurement carry the new generation and the new mode. A change to hardware
loops written for a channel that is already in hardware loops is still
applied, and its loop-init item restarts the loop state from the current
rates. A host NCO command pending at the visit was accepted under the old
generation. It applies at that visit if it is due, and otherwise it is
dropped as stale at the channel's next visit.

A front-end restart cancels every pending mode change, and the channel
keeps its mode. Each cancel is reported by an event record with code 11,
the front-end flag, block 0, the channel's generation (unchanged) and the
mode that was requested in detail bit 0.

Loop-init items
~~~~~~~~~~~~~~~

A loop-init item tells the loop engine to rewrite the channel's whole loop
state from the rates it carries. The correlator sends one at every commit it
applies, stop commits included, and at every change to hardware loops. A
visit makes at most one, and a commit and a change to hardware loops in one
visit share it. The item follows the visit's truncated dump and comes ahead
of the visit's dump. It makes no record.

=============  ==============================================================
Field          Value
=============  ==============================================================
channel        the channel (record header)
generation     the channel's generation after the visit's commit and mode
               change (record header)
hw_loop        the loop mode after the visit
profile        ``loop_profile`` of the channel's configuration
int_periods    ``int_periods`` of the channel's configuration
carrier_rate   the carrier rate in force for the block: the committed rate
               after a commit, the rate after any command applied at the
               visit otherwise
code_rate      the code rate in force for the block, likewise
=============  ==============================================================

The other header fields and the record beats are zero.

Every record item also carries these loop fields. A truncated dump carries
those of the old track: its mode, profile and ``int_periods`` from before the
commit, and the rates in force before it. The other records of a visit carry
the visit's. An event that belongs to no visit (a commit cancelled by
software, a stale loop command, the events of a front-end restart) carries
the channel's current mode in ``hw_loop`` and zero in the other loop fields,
and a block-lost event carries zero in all of them.

Commands from the loop engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every dump item with ``hw_loop`` set, truncated dumps included, gets exactly
one command back from the loop engine, with the channel and the generation
of the dump. Commands are handled as follows.

* A command with ``has_command`` set whose generation is the channel's
  current one is written into the channel's pending slot, replacing a
  pending command. It applies at the channel's next visit whatever the
  block, and no event reports it.
* With ``align`` set, the block it applies in starts with ``int_count``
  equal to the command's ``int_count``, before any code epoch on its first
  sample. The value must lie in 1 to ``int_periods``. This is how the loop
  engine moves the integration to the data-bit edge after bit
  synchronization.
* A command with ``has_command`` set and an older generation is dropped and
  reported as stale between visits (event 5, with the block the scheduler
  is on when it is reported).
* A command without ``has_command``, or a current command for a channel
  that is no longer enabled, is dropped without a report.

A channel whose last hardware-loop dump has left the correlator is not
started on its next visit until a command of that channel has come back.
Any command of the channel releases it, current or stale. The command of a
dump is thus always in the pending slot before the channel's next visit
reads it, and applies from the first block after its dump. Because the
next commit or mode change of the channel applies at that visit too, a
command with ``has_command`` set is never stale in normal operation. Only
the command for a commit's truncated dump carries an old generation, and
the loop engine's short path gives it no ``has_command``. A front-end
restart waits until every outstanding command has come back before it
stops the channels.

With a few channels enabled the interlock can hold a visit for up to the
loop engine's 48 cycles from the dump's acceptance to its command. With
more channels the other visits fill that time.

Item path to the loop engine
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Records and loop-init items leave the visit end in the order of
`Records of a visit`_, through a buffer inside the correlator, on a
valid/ready handshake to the loop engine. The correlator never waits for
the loop engine. Instead the visit end follows the loop engine's worst
accept schedule as the loop engine specification states it ("Issue
schedule"): after any item the engine takes nothing for 4 cycles, and
after a hardware-loop dump (truncated or not) nothing for 42 cycles, which
the correlator rounds up to the 48-cycle budget. So the visit end emits an
item at most every 4 cycles, and nothing in the 48 cycles after a
hardware-loop dump. Software-loop dumps are not held, because the loop
engine passes them like any other record.

The hold delays the measurement and the events of a visit that dumps for
hardware loops by up to 48 cycles. The next visit streams meanwhile, so the
hold costs no time when visits stream. With 64 hardware-loop channels
dumping in nearly every block, ``tb_corr`` (test ``hw_loops_64``, ``make
test``) measures 4,149 cycles per block on average and 4,160 at worst, the
same as with software loops. Visits that do not stream, such as the visits
of a lost block, take at least 48 cycles each when their channel dumps in
hardware loops, so a lost block with 64 such channels takes at least
64 × 48 = 3,072 cycles, within the 5,200-cycle budget of a block.

The buffer holds four items. With the engine on its stated schedule every
item is taken in the cycle after it enters the buffer, so at most one item
waits. A visit makes at most seven items and one dump item (see
`Records of a visit`_), and without the hold they would all reach the
buffer while the engine works on the dump. The hold moves that wait into
the visit end, where it costs no storage. The three spare entries absorb
the engine's output register being held by the record writer, which keeps
its ready low for at most four cycles at a time (interface document,
"Record writer"), during which at most two more items arrive. An assertion
checks that no item ever meets a full buffer, and ``tb_corr`` reports the
deepest use, which is one entry in every test (``make test``). The record
writer's rate is shared with the acquisition engine through the record
arbiter, but that engine sends one record per searched code and one at the
end of a search, far apart, so the sharing takes at most one record slot
from any burst of the correlator's items.

Per-block progress
~~~~~~~~~~~~~~~~~~

Once the scheduler has taken a block, every visit of that block ends
within ``(N + 1) * 80 + 48`` core cycles, where ``N`` is the number of
channels visited for the block: 80 cycles a visit as budgeted, one visit
for the preload and the loop engine's 48 cycles for the interlock of the
last visit. This holds whatever commits, commands and record stalls do,
as long as the ring and the code generator keep up. It is 5,248 cycles
with 64 channels, within the 6,000 cycles of a block at 40.96 Msps.

Records of a visit
~~~~~~~~~~~~~~~~~~

A visit emits its items in this order, each only when it applies:

1. truncated dump;
2. loop-init item;
3. dump;
4. measurement;
5. events: commit refused late, command cancelled, commit applied, loop mode
   changed, command stale, command applied, channel error;
6. block lost, after the last visit of a lost block.

A visit makes at most seven items, for example the visit of a commit with a
pending mode change to hardware loops and a pending host command on the
last visit of a lost block (truncated dump, loop-init, measurement, command
cancelled, commit applied, loop mode changed, block lost), and at most one
dump item.

Short block
-----------

The configuration field ``BlockWords`` gives the words in a block. The
engine uses 64, and ``mgb_top`` refuses any other value. The proofs of
sample conservation and of the scheduler's visits use 2 words (16
samples), so that a trace of a few dozen cycles holds several whole
blocks, and the progress proof uses 16 words. A short block must be a
power of two from 2 to 64 words.

With ``BlockWords = W``, block ``b`` holds words ``Wb`` to ``Wb+W-1``, and
word ``w`` of the block is written to ring address ``64 * slot + w``, so
only the first ``W`` words of each slot are used. The ingest, its block
events and the correlator's ring reads keep every rule of the full block:

* a block is ready when all ``W`` of its words reached its own slot, and
  lost otherwise;
* every block gets one event, in block order, with block 0 after a restart
  marker;
* a ring slot is written only while the ingest owns it, and the
  correlator releases it once, after the last read of its block;
* a streaming visit of a ready block reads the ``W`` words of the slot
  once each, in order, and channels are visited in increasing order.

The progress bound of `Per-block progress`_ is kept unchanged. The
80-cycle visit budget is meant to hold a visit that waits for the loop
engine's 48 cycles, and that wait does not shrink with the block.

The visit end holds one code generator store at a time. Whenever the
next visit can already be joined, it takes a visit's store 11 cycles after
that visit's last group (seven cycles to done and four store cycles). The
next visit's store comes one cycle after its own last group, at least
``W`` cycles after the earlier visit's last group. So below 16 words the
next store can arrive before the earlier one is taken and overwrite it,
and the later visit end then waits for a store. Blocks of 16 words or more
keep the hand-off, which the progress proof shows at 16.

What counts samples from the start of a block does not follow the short
block: the carrier and code NCO steps of a visit, the code generator's 64
groups, the tap sums, and the offsets and sample indices of dumps,
measurements and epochs. The datapath and the code generator are built
for 64 words only, and the proofs replace them with models (the
datapath's outcome is free, and the code generator gives ``W`` groups a
visit).

The bounded proofs count their depth in core cycles from reset. The ingest
proofs run 21 cycles, and their cover takes a second ready block at cycle
18 and a ready block from a slot that the correlator had released at
cycle 20, so every rule above is checked on a block that follows a whole
block through the ring and the event queue, and on the reuse of a ring
slot. A full event queue is out of their reach. The correlator's visit
proof runs 44 cycles, and its cover takes a third block at cycle 43 after
two blocks with visits, so the visit and ring-read rules are checked
across two whole blocks and the hand-over between them. The progress
bound (288 cycles with two channels) is out of reach of a bounded check
of two blocks, so it has an unbounded proof only, and that proof has not
finished. The test plan gives the results.

Acquisition
-----------

The acquisition engine is described in its own document. One of its rules
is settled here because it constrains the sample path.

**Gap during a snapshot capture.** The capture stage checks that the word
index of the ingest word stream advances by one from word to word. On a
gap it aborts the capture, marks the snapshot invalid, reports the error
through the event ring and the acquisition status, and refuses any search
of that snapshot until a new capture completes. A snapshot never joins the
samples on the two sides of a gap.
