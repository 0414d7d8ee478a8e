Acquisition engine
==================

The acquisition engine looks for signals in a 4 ms snapshot of the sample
stream. The capture decimates the stream to 2,048 points per millisecond.
Then, for each code, Doppler bin and 1 ms block, the engine mixes the block
down by the bin frequency, transforms it, multiplies it by the conjugate
spectrum of the code and transforms it back. One pass gives the circular
correlation of the block with the code at all 2,048 lags. The squared
magnitudes of the four blocks are summed cell by cell, and the sums of the
last block stream through a peak tracker that keeps the four largest
separated peaks and the mean cell value.

::

   snapshot RAM -> mixer ------+
                               +--> forward FFT --+--> code-spectrum RAM
   replica generator ----------+                  |            |
                                                  v            v
                                                multiply by conj(C)
                                                         |
                                                         v
                                       inverse FFT --> |z|² --> sums --> peak tracker

The search is one pipeline that takes one point per core cycle. Each code's
spectrum is made first, by the replica generator feeding the same forward
FFT, and written to the code-spectrum RAM. The search then runs bin by bin
and, inside a bin, block by block. Codes longer than a block are searched
segment by segment (see `Segment search`_).

A point is one decimated sample at 2.048 Msps, a block is 2,048 points
(1 ms), and a cell is one lag in one Doppler bin. The NumPy model in
``dv/acq`` follows every rule below, and ``make acq-model`` measures its
loss and detection rate (see `Loss and detection`_).

Capture
-------

A capture is armed with a start block ``B``, a decimation ``D`` and a
requantization shift ``k``. ``D`` is the sample rate over 2.048 MHz (20 at
40.96 Msps) and may be 1 to 31. From word ``64B`` of the ingest word
stream on, the capture sums the levels of ``D`` consecutive samples, for I
and Q separately:

``S[m] = sum of (2c + 1) over samples 512B + mD to 512B + mD + D - 1``

for points ``m = 0`` to 8,191. ``S`` lies in ``-15D .. 15D``, which is 10
bits at D = 20. The stored code is

``q[m] = clamp(S[m] >> (k + 1), -8, 7)``

with an arithmetic shift, and it stands for the level ``2q + 1`` like a
front-end code. In other words, the front end's own quantizer is applied to
``S / 2^k``. The snapshot RAM (2,048 × 32) holds four points a word, point
``4w + j`` in bits ``8j + 7`` to ``8j`` of word ``w`` with the I code in
the upper four bits. The start index ``512B`` is recorded with the
snapshot.

With the front-end noise at its usual loading of about 6 levels rms per
component, ``S`` has about 27 levels rms at D = 20, and k = 2 stores it at
about 6.5 levels, the same loading again. Software picks ``k`` so that
``S / 2^k`` has about 6 levels rms. The choice matters, because a shift
one step too small clips many points and one step too large leaves only
the inner levels:

=====  ===============================  ==============================================
k      Loss against floating point      Measured by
=====  ===============================  ==============================================
1      0.359 dB (standard error 0.026)  ``make acq-model ACQ_SHIFT=1 ACQ_TRIALS=200 ACQ_SEED=1``
2      0.073 dB (standard error 0.005)  ``make acq-model ACQ_SEED=1``
3      0.147 dB (standard error 0.015)  ``make acq-model ACQ_SHIFT=3 ACQ_TRIALS=200 ACQ_SEED=1``
=====  ===============================  ==============================================

The capture checks that each word index is one more than the one before,
from word ``64B`` to the snapshot's last word. On a gap it aborts as the
specification requires ("Gap during a snapshot capture"). A capture armed
after word ``64B`` has passed is refused as late, and a front-end reset
cancels an armed or running capture.

While a capture is armed, the first word past word ``64B`` decides
between the two cases. If it follows the word before it, the capture was
armed late and is refused, and otherwise it is aborted on the gap. The
boxcar takes one sample per core cycle, so words must come at least eight
core cycles apart (at 40.96 Msps and 480 MHz they come every 94 cycles).
A word that reaches the engine in cycle ``c`` is checked and enters the
two-word capture FIFO in cycle ``c + 2``. The boxcar takes the FIFO's
head word in any cycle in which it holds no word or works on lane 7 of its
word, but not before the cycle after that word entered, and it works on
lane ``j`` in the ``j + 1``-th cycle after the take. A word in the boxcar
holds no FIFO entry. A word that enters while the FIFO holds two words,
counted before any take in that cycle, aborts the capture like a gap. The registers and event records of the capture and the search are
given in the interface document.

Snapshot dump
-------------

Software can copy the captured snapshot to system memory with a DUMP, for
example to check a search against the NumPy model on the very points that
the engine used. The dump unit (``mgb_acq_dump``) reads the snapshot RAM one
word a cycle through the read port that the mixer uses, which is free
because a search and a dump never run together. It packs 16 words into a
64-byte record and offers the record to the record arbiter on the
lowest-priority port, so tracking records and acquisition events always go
first. The 2,048 words make 128 records in the snapshot ring, and unless
the dump wraps the ring, they form an image of the snapshot RAM.

The unit keeps at most 8 records unanswered, counting each from its grant
at the arbiter until the record writer reports it written or not written.
This leaves at least half the outstanding bursts and 120 queue entries to
the tracking records during a dump, so the measurement-record latency
target still holds (the interface document gives the budget). Reading
takes about 18 cycles a record, and with a 1 µs write round trip the
credit allows about 8 records a microsecond, so an unloaded dump takes
roughly 16 µs.

When all 128 records are answered, the unit makes the snapshot-dumped
event with the number written and the number not written, and DUMPING
falls. A record that is not written (ring disabled, halted or full, record
queue full, or an error response) is not retried, and software can simply
dump again, because the snapshot stays valid until the next ARM. A record
whose B response comes after its ring halted counts as not written, even
when that response is OKAY. For example, if record 40 gets SLVERR while
records 41 to 47 are in flight and are answered OKAY, the event reports
40 written and 88 not written.

Doppler mixer
-------------

Bin ``b`` (0 to at most 63) has the frequency word ``F[b] = F0 + b * FSTEP``
modulo 2^24, in units of 2^-24 cycle per point (0.1221 Hz at 2.048 Msps).
The standard search uses ``F0 = -81,920`` (-10 kHz), ``FSTEP = 4,096``
(500 Hz) and 41 bins. The phase of point ``n`` (0 to 2,047) of a block is
``theta = n * F[b]`` modulo 2^24. It restarts at every block, which the
noncoherent sum allows. The top six bits ``t = theta[23:18]`` select

* ``SIN[t] = round(127 sin(2 pi (t + 1/2) / 64))``
* ``COS[t] = round(127 cos(2 pi (t + 1/2) / 64))``

(no entry is a tie), and with the levels ``LI = 2qI + 1`` and
``LQ = 2qQ + 1`` the mixer gives

* ``MI = LI * COS + LQ * SIN``
* ``MQ = LQ * COS - LI * SIN``

which multiplies the point by ``exp(-j theta)``, like the tracking wipe-off.
The half-step offset of the table centres the phase error, which stays
below 1/128 cycle. ``|SIN| + |COS|`` is at most 179, so ``MI`` and ``MQ``
stay within ±2,685 and enter the forward FFT unscaled.

Replica generator
-----------------

The replica is the code as the capture would see it without noise or
Doppler. Its code NCO has the tracking format (a 24-bit chip index and a
32-bit fraction) and a rate ``R`` in units of 2^-32 chip per full-rate
sample, which is 107,269,325 for 1.023 Mcps at 40.96 Msps. Point ``m`` is
the sum of the chip signs (+1 for chip 0, -1 for chip 1) of the full-rate
samples ``mD`` to ``mD + D - 1``, where sample ``s`` takes the chip at phase
``P0 + s * R`` and the chip index wraps at the code length. A point thus
lies in ``-D .. D``, the decimated code that the capture would store for a
clean signal.

``D * R`` must be below one chip, so a point spans at most two chips and
equals ``w * c0 + (D - w) * c1``, where ``w`` counts the samples still on
the first chip. The generator forms ``R, 2R, ..., (D - 1) R`` once per
search, finds ``w`` in one cycle by comparing them with the distance to the
next chip boundary, and advances the phase by ``D * R`` per point.

Chips come from the signal table entry as in tracking (the specification's
"Code chips"), from the two LFSRs or from the code memory. The replica
carries no BOC subcarrier. A frame may not pause, so the code-memory words
that a frame needs (at most five for a 1 ms code at 1.023 Mcps) are read
before it starts, and tracking keeps its priority on the code memory. In a
standard search ``P0 = 0``, so the 2,048 points are one period of a 1 ms
code. In a segment search ``P0`` is the phase of the slice (see `Segment
search`_). The generator holds five words, fetched in the order that
the frame uses them (after the word that holds chip ``L - 1`` comes the
base word again), so a memory code in a standard search must need at most
five words per frame, as a 1 ms code at 1.023 Mcps does. The forward FFT
takes ``r[m] * 2^(10 + e)`` as I and zero as Q, where ``e`` is the largest
integer up to 4 with ``D * 2^e`` at most 20 (4 for D = 1, 3 for D = 2, 2
for D = 3 to 5, 1 for D = 6 to 10 and 0 above). We scale a small D up
because its code spectrum would otherwise sit so close to the rounding of
the product that the noise near lag 0 rises well above the floor. Every C/A
replica thus enters at no more than the level of D = 20, and the input stays
within ±31,744 for D up to 31.

FFT
---

The acquisition engine has two 2,048-point FFTs, ``mgb_acq_fft`` with
``Inverse`` set to 0 and to 1. Both are radix-2² single-path delay
feedback pipelines that take one point per cycle and give one point per
cycle. The forward FFT takes a frame in natural order and gives its
spectrum in bit-reversed order (decimation in frequency). The inverse FFT
is the mirror structure, so it takes a spectrum in bit-reversed order and
gives the time series in natural order, and no reorder buffer is needed
between them. Ten butterfly stages with spans 1,024 down to 2 work in
pairs (a butterfly and a butterfly with a trivial multiply by ``-j``),
with a twiddle multiply after each pair, and a radix-2 stage of span 1
ends the chain because 2,048 = 2·4^5.

Ports
~~~~~

==================  ===  ====  ==============================================
Port                Dir  Bits  Meaning
==================  ===  ====  ==============================================
``clk_i``           in   1     core clock
``rst_ni``          in   1     reset, active low, asynchronous
``in_valid_i``      in   1     point valid
``in_i.first``      in   1     first point of a frame
``in_i.shift``      in   11    shift mask of the frame, read with ``first``
``in_i.point``      in   32    point, 16-bit signed ``i`` and ``q``
``out_valid_o``     out  1     point valid
``out_o.first``     out  1     first point of a frame
``out_o.last``      out  1     last point of a frame
``out_o.overflow``  out  1     the frame saturated somewhere, with ``last``
``out_o.point``     out  32    point, 16-bit signed ``i`` and ``q``
==================  ===  ====  ==============================================

The input and output structs are the type parameters ``req_t`` and
``rsp_t`` (``mgb_fft_req_t`` and ``mgb_fft_rsp_t`` in ``mgb_acq_fft_pkg``).
There is no ready in either direction. A frame is 2,048 points with
``in_valid_i`` high on consecutive cycles, the first of them marked with
``first``. Frames may follow each other with no gap, or with any gap
between them, and the output shows the same gaps. A gap inside a frame
is not allowed, and an assertion checks it. Every output point of a frame
appears exactly 2,088 cycles after the input point at the same position,
in both directions, so frame point ``p`` that enters in cycle ``t + p``
leaves in cycle ``t + p + 2088`` (``make run-tb_fft`` checks this on
every frame). Nothing is reset or flushed between
frames. A reset clears the frame counters and every valid flag, so the
points in flight are lost and no output appears until a new frame has
passed through. A frame may start in the first cycle after the reset.

Numbers
~~~~~~~

Points are two 16-bit two's-complement components, ``i`` and ``q``, and we
write a point as ``z = i + j q``. Every intermediate value below is an
exact integer until ``R`` or ``T`` rounds it, and ``>>`` is an arithmetic
shift right (rounding toward minus infinity). Saturation is
``sat(v) = min(max(v, -32768), 32767)``.

After a butterfly, each component is rounded by the stage's bit of the
frame's shift mask:

* mask bit clear: ``R(v) = sat(v)``
* mask bit set: ``R(v) = sat((v + 1) >> 1)``

Twiddles are 16-bit numbers with 14 fraction bits. For ``n = 0`` to 511
we use ``c[n] = round(16384 cos(2 pi n / 2048))`` and
``s[n] = round(-16384 sin(2 pi n / 2048))``, and no value is a tie. The
generated table (``mgb_acq_fft_table_pkg``, written by
``mgb_acq_fft_table.py``) holds ``n = 0`` to 255. The RTL takes
``c[256] = -s[256] = 11585`` as a constant and ``c[n] = -s[512 - n]``,
``s[n] = -c[512 - n]`` above 256, which gives exactly the same values.
Twiddle ``W[k] = C[k] + j S[k]`` for ``k = 512 m + n`` (``m`` from 0 to 2)
is

====  =========  =========
m     C[k]       S[k]
====  =========  =========
0     ``c[n]``   ``s[n]``
1     ``s[n]``   ``-c[n]``
2     ``-c[n]``  ``-s[n]``
====  =========  =========

which is ``exp(-j 2 pi k / 2048)`` rounded. The inverse FFT uses
``C[k] - j S[k]`` instead. A twiddle multiply of ``z = i + j q`` by
``C + j S`` forms ``PI = i C - q S`` and ``PQ = i S + q C`` exactly and
gives ``T(PI) + j T(PQ)`` with ``T(v) = sat((v + 8192) >> 14)``. Since
``W[0] = 16384``, a multiply by one returns its input unchanged.

The ``overflow`` flag on a frame's last output point is 1 when any
``sat`` of any stage clipped a value while that frame was computed. It
is 0 on every other point.

Stage equations
~~~~~~~~~~~~~~~

The rules are written on whole frames. ``z[p]`` is the point at stream
position ``p`` (0 to 2,047) of a stage's input, and ``y[p]`` that of its
output. Each stage works on a frame alone.

A butterfly stage of span ``S`` (a power of two from 1 to 1,024) pairs
every ``p`` with ``(p mod 2S) < S`` with ``p + S``:

* ``y[p] = R(a + b)``
* ``y[p + S] = R(a - b)``

with ``a = z[p]`` and ``b = z[p + S]``, or ``b = ROT(z[p + S])`` when
``p + S`` is a rotated position of the stage. ``ROT`` is ``-j`` in the
forward FFT (``i + j q`` becomes ``q - j i``) and ``+j`` in the inverse
FFT (``-q + j i``). It is applied before the sum, so ``-(-32768)`` does
not clip. In NumPy, with ``z`` reshaped to ``(-1, 2, S)``, the sum is
``z[:, 0] + z[:, 1]`` and the difference ``z[:, 0] - z[:, 1]``.

A twiddle stage of pair span ``L`` (1,024, 256, 64, 16 or 4) gives
``y[p] = z[p] W[k(p)]`` with the rounding above, where ``u = p mod 2L``,
``h = L / 2``, the quarter is ``g = u // h``, ``r = u mod h`` and

``k(p) = r · e[g] · (1024 / L)``, with ``e = (0, 2, 1, 3)``.

The index ``k`` stays below 1,536.

The two directions chain these stages as follows. Mask bit ``b`` belongs
to the ``b``-th butterfly stage that the data passes through. Rotated
positions are those with ``(p mod 2L) >= 3L/2`` for the pair span ``L``
of the row.

=====  ==========================  ==========================
Step   Forward (natural in)        Inverse (bit-reversed in)
=====  ==========================  ==========================
1      span 1,024, bit 0           span 1, bit 0
2      span 512, bit 1, rotated    twiddle, L = 4
3      twiddle, L = 1,024          span 2, bit 1
4      span 256, bit 2             span 4, bit 2, rotated
5      span 128, bit 3, rotated    twiddle, L = 16
6      twiddle, L = 256            span 8, bit 3
7      span 64, bit 4              span 16, bit 4, rotated
8      span 32, bit 5, rotated     twiddle, L = 64
9      twiddle, L = 64             span 32, bit 5
10     span 16, bit 6              span 64, bit 6, rotated
11     span 8, bit 7, rotated      twiddle, L = 256
12     twiddle, L = 16             span 128, bit 7
13     span 4, bit 8               span 256, bit 8, rotated
14     span 2, bit 9, rotated      twiddle, L = 1,024
15     twiddle, L = 4              span 512, bit 9
16     span 1, bit 10              span 1,024, bit 10, rotated
=====  ==========================  ==========================

In the forward FFT the rotated stage of a pair is its second one (span
``L / 2``), and in the inverse FFT it is the second one in data order
(span ``L``). Without rounding, the forward FFT gives ``y[p] =
X[bitrev(p)]`` with ``X[f] = sum over n of x[n] exp(-j 2 pi f n / 2048)``,
and the inverse FFT given ``z[p] = X[bitrev(p)]`` gives ``y[n] = sum over
f of X[f] exp(+j 2 pi f n / 2048)``, each divided by 2 to the number of
set mask bits. Here ``bitrev`` reverses the 11 bits of its argument (for
example position 1 holds bin 1,024 and position 6 holds bin 768).

For example, a forward frame with ``(1000, 0)`` at position 0 and zero
elsewhere gives ``(1000, 0)`` at every output position with mask 0, and
``(500, 0)`` with only bit 0 set. Forward mask ``0x555`` and inverse mask
``0x2AA`` together shift by 11 bits, so a round trip through both returns
the input with rounding noise only.

Delay lines
~~~~~~~~~~~

A butterfly stage of span ``S`` holds ``S`` points in its feedback delay
line, so the pipeline holds 2,047 points in lines plus its registers. The
lines of 1,024, 512 and 256 points are one-port RAMs behind
``mgb_ram_sp`` that take one write and one read per word period:

=====  ========================  ===============  ================
Span   Words by bits             Points per word  ASAP7 macro
=====  ========================  ===============  ================
1,024  256 × 128                 4                fakeram_256x128
512    256 × 64                  2                fakeram_256x64
256    128 × 64                  2                fakeram7_128x64
=====  ========================  ===============  ================

The lines of 128 points and less are flops (at most 4,096 bits each).
Each FFT has its own set, so the acquisition engine uses six such macros.
A butterfly stage takes ``S + 1`` cycles and a twiddle stage 6 cycles,
which makes the 2,088 cycles above (2,047 + 11 + 5 · 6). A line moves on
every cycle, valid or not, which is what lets a frame drain while the next
one fills. Once the input of a RAM line has carried no valid point for the
line's delay plus four cycles, the line holds only bubbles, so it stops
its RAM accesses until the next valid point. The flop lines keep shifting,
but bubbles enter every line as zero, so an idle pipeline stops toggling
once its last frame has drained.

The unit testbench (``make run-tb_fft``) streams the frames of the
acquisition model's vector script through both FFTs with the gaps the
script gives, and compares every output point, both frame markers, the
overflow flag and the latency with the script's expected values. It also
sends four frames of Gaussian noise (2,000 LSB rms) through a forward FFT
with mask ``0x555`` chained to an inverse FFT with mask ``0x2AA``. The result must match the
input within 4 LSB rms and 96 LSB at most, which leaves a margin over the
error that the rules above give for such frames (about 2.7 LSB rms and
50 LSB at most). A reset in mid-frame, followed by a
frame in the first cycle after it, closes the run.

Scaling
-------

Every frame carries its own shift mask (see `FFT`_). The masks below keep
the noise of a search far above one rounding step and far below
saturation. They shift in the first stages, so no intermediate stage of a
C/A search comes near full scale. The rms values are those of a search at
40 dB-Hz with k = 2.

=========  ======  ====================================  ==============================
Frame      Mask    Input, rms per component              Output, rms per component
=========  ======  ====================================  ==============================
signal     0x00F   mixer output, about 830               about 2,360
replica    0x07F   ``r[m] * 2^(10 + e)``, about 18,700   about 4,700, and at most
                                                         27,791 over the 32 C/A codes
inverse    0x03F   product, about 950                    about 675
=========  ======  ====================================  ==============================

No C/A replica saturates. A signal frame saturates only for a strong
interferer (a full-scale tone does), and an inverse frame only for a
correlation peak above about 60 dB-Hz. Both cases set the overflow flag of
the search (see `Peaks and noise floor`_).

Code multiply
-------------

The code-spectrum RAM (2,048 × 32) holds the replica's forward FFT output
in stream order, so word ``p`` holds bin ``bitrev(p)``, with I in bits 31:16
and Q in bits 15:0. As a signal spectrum leaves the forward FFT, its point
``X`` at stream position ``p`` meets ``C`` from word ``p``. The product
with the conjugate is formed exactly (33 bits):

* ``PI = XI * CI + XQ * CQ``
* ``PQ = XQ * CI - XI * CQ``

and the inverse FFT takes ``sat((P + 2^13) >> 14)`` for each component,
with ``sat`` as in the FFT section.

The inverse FFT output at lag ``t`` is then the correlation of the block
``x`` with the replica ``r`` moved ``t`` points later,
``z[t] = sum over n of x[n + t] r[n]``, with indices modulo 2,048. A peak at
lag ``t`` therefore means that a code epoch falls on point ``t`` of each
block, which is full-rate sample ``512B + tD`` of the snapshot, within one
point.

Magnitude and sums
------------------

Each inverse FFT output gives ``M = (ZI² + ZQ²) >> 2``, which is at most
2^29. A cell value is the sum of ``M`` over the four blocks, at most 2^31,
so it fits the 32-bit sum RAMs with no saturation. Block 0 writes its
``M`` to bank 0, block 1 adds bank 0 and writes bank 1, block 2 adds bank 1
and writes bank 0, and block 3 adds bank 0 and sends the cell value to the
peak tracker instead of writing it back. The cells of a bin thus reach the
tracker in lag order 0 to 2,047, and the bins follow in search order.

The bank read is registered before its adder, because the RAM's output
delay and a 32-bit add did not leave the slack that layout needs. A sum is
therefore written back three cycles after its cell was read, and when
frames follow each other with no gap those writes would meet the next
block's first reads in the one-port bank. The last three lags of a block
(2,045 to 2,047) are therefore kept in flops instead of the bank.

Peaks and noise floor
---------------------

The peak tracker holds a list of at most four entries, each a cell value,
its lag and its bin. The list is ordered by value with the largest first,
and among equal values the earlier one comes first. It starts empty for
each code. A cell and an entry are neighbours when their bins differ by at
most one and their lags by at most two, and in a standard search lags are
compared modulo 2,048 (lags 2,047 and 1 are neighbours). The lag distance
is two because, at two points per chip, the correlation of one signal
spreads over two lags to either side of its code phase. For each cell
value ``v``, in stream order:

1. If a neighbour entry has a value of ``v`` or more, the cell is dropped.
2. Otherwise every neighbour entry is removed from the list.
3. If the list still holds four entries, the cell is dropped when ``v`` is
   not above the last entry's value, and otherwise the last entry is
   removed.
4. The cell is inserted after every entry whose value is ``v`` or more.

The list sits in registers, and the four neighbour tests and comparisons
are made in parallel, so one cell is taken per cycle and no RAM is
searched. The update for a value must see the list that the value before
it left, because adjacent lags come on consecutive cycles. The rule keeps
only the largest value of a cluster of neighbours, so the flanks of a
correlation peak (the nearby lags and bins) are not reported as peaks of
their own. For example, if bin 1, lag 101 has 400 and bin 2, lag 100
later has 500, the second value is a neighbour of the first and larger,
so it replaces it. If bin 3 has 460 at lag 0 and 450 at lag 2,047, the
value at lag 2,047 comes later in the line, finds its larger neighbour at
lag 0 and is dropped.

The noise floor is ``floor(T / N)``, where ``T`` is the 64-bit sum of every
cell value sent to the tracker for the code and ``N`` the number of those
cells (2,048 times the bin count in a standard search). The quotient fits
32 bits because no cell value exceeds 2^31, and a serial
divider forms it in 32 cycles after the code's last value, while the next
code's replica frame passes. The result of a code holds

========================  =====================================================
Field                     Meaning
========================  =====================================================
peaks 0 to 3              cell value (32 bits), lag or hypothesis
                          (16 bits), bin (6 bits), largest first
peak count                entries in the list, 0 to 4
noise floor               ``floor(T / N)``, 32 bits
overflow                  a forward or inverse frame of the code's search
                          reported overflow, or the product saturated
========================  =====================================================

Segment search
--------------

A code longer than a block is searched through a window of hypotheses that
software sets from aiding. Hypothesis ``h`` says that the code phase at
point 0 of the snapshot is ``Q + h * D * R``, where ``Q`` is the window's
start phase (chip index and fraction) and ``R`` the code rate, code Doppler
included. A search of ``G`` segments (1 to 63) covers ``h = 0`` to
``1,025 G - 1``.

For segment ``s`` and block ``j`` the replica generator makes 1,024 points
from phase

``Q + (1,025 s + 1,024 + 2,048 j) * D * R``

taken modulo the code length, followed by 1,024 zero points. Lags 0 to
1,024 of the inverse FFT do not wrap around the frame, so they are linear
correlations, and lag ``t`` of segment ``s`` is hypothesis
``h = 1,025 s + 1,024 - t``. Lags 1,025 to 2,047 never reach the tracker
or the noise floor. The tracker keeps ``h`` in place of the lag, and
hypotheses that differ by at most two are neighbours, also across a
segment boundary, with no wrap at the ends of the window. For example, with ``Q`` at chip 0 and the signal's code phase at point 0 equal
to 1,500 points (749.3 chips), the peak appears at lag 549 of segment 1.

The noise floor of a segment search divides by ``N = 1,025 × bins × G``,
and a search of 63 segments reaches hypothesis 64,574, which still fits
the 16-bit lag field.

Each block needs its own slice, so the code-spectrum RAM is rewritten
before every signal frame. Every signal frame therefore follows its own
replica frame, and the search runs at half rate in the order segment, bin,
block. The slices of a segment are the same for every bin, but the RAM
holds one spectrum, so they are made again for each bin. Coherent
integration is 1,024 points (0.5 ms), so a segment search is 3 dB less
sensitive than a standard search.

A START with SEGMENT set searches code table entry 0 alone. Its result is
that of code 0, and the overflow flag also covers every replica slice. The
registers are given in the interface document, and the START is refused
unless all of the following hold:

* the code count is 1 and ``G`` is 1 to 63,
* the signal of code table entry 0 is a memory code of at least 2,048
  chips,
* the chip index of ``Q`` is below the code length,
* the bin count and the rate are valid as in a standard search.

A slice can start at any chip, so a segment search takes its chips from
the code memory only (an LFSR code can be loaded there for it). Chip ``c``
of a memory code is bit ``c mod 256`` of word ``base + floor(c / 256)``.
The generator reads five words before the slice starts, beginning with the
word that holds the slice's first chip, and after the word that holds chip
``L - 1`` comes the base word again. A slice covers at most
``1,024 D R + 1`` chips, so five words hold every slice when ``D R`` is at
most 3/4 chip, and software must keep to that. At 1.023 Mcps and D = 20 a
slice covers about 512 chips, which is three words, or four when the slice
wraps at the end of a code whose length is not a multiple of 256.

The sequencer keeps two phases as chip index and fraction: the phase of
block 0 of the current segment and that of the next slice. The segment's
phase is ``Q + 1,024 D R`` at the start and advances by ``1,025 D R`` (as
``1,024 D R`` and then ``D R``) from segment to segment. The slice phase
advances by ``2,048 D R`` from block to block and returns to the
segment's phase at every new bin. ``D R`` is the replica generator's point
step, the low 32 bits of ``D × R``. Each step is a 32-bit fraction add, a
chip add with the carry, and one subtraction of the code length ``L`` when
the chip index reaches it, spread over three cycles while the signal frame
streams. One subtraction is enough because every step stays below 2,048
chips, which is why the code must be at least that long.

Search time
-----------

A standard search (32 codes, 41 bins, four blocks) streams one replica
frame and 164 signal frames per code, back to back. The replica frame of
the next code can follow the last signal frame of a code with no gap,
because its outputs write the code-spectrum RAM only after that signal
frame has read it, and the one-port RAM never sees a read and a write in
one cycle.

================================================  =========================
Item                                              Core cycles
================================================  =========================
replica frame, per code                           2,048
signal frames, per code (41 × 4 × 2,048)          335,872
32 codes                                          10,813,440
drain of the last frame (two FFTs, registers)     about 4,200
total                                             about 10.82 million
================================================  =========================

At 480 MHz that is 22.5 ms against the 30 ms that the specification allows
from the end of the capture. The remaining 3.6 million cycles cover stalls
of the replica generator on the code memory. A segment search with 41 bins
streams 164 replica frames and 164 signal frames per segment, which is
671,744 cycles (1.40 ms), plus a few cycles between frames and the drain
at the end. A window of ±1,000 points (two segments) thus takes about
2.8 ms.

Loss and detection
------------------

The model runs a floating-point chain and the fixed-point chain above on
the same front-end samples. Its front end has the signal equations of the
testbench's plant: one GPS C/A signal with 50 bit/s data, Gaussian noise of 6 levels rms per
component, and the 4-bit quantizer at 40.96 Msps. Each trial draws the PRN,
the Doppler (uniform in ±10 kHz), the code phase, the carrier phase and the
data bits from a seeded generator. The floating-point chain takes the mean
of each boxcar, mixes with exact exponentials and uses double-precision
FFTs, with the same matched replica and peak rule.

The loss is measured on the deflection of the cell at the true lag and
bin, ``(A - mean) / sd``, where the mean and standard deviation are taken
over every cell more than three lags from the true one. We average the
deflection over the trials for each chain, and the loss is ``10 log10`` of
the floating-point mean over the fixed-point mean. Its standard error
comes from 2,000 bootstrap resamples of the trials. Because both chains
see the same noise, the ratio is much more precise than either deflection.
A trial is a detection when the first peak is within one lag and one bin
of the truth.

The model studies draw their trials from seeds 101 and up (``ACQ_SEED``),
which the testbench never uses. Seeds 101 and 102 served to choose among
candidate peak statistics, seeds 103 and 104 to check the choice, and seeds
201 to 204 were kept apart for the paired decision below. The 100
testbench trials of ``make acq`` come from the plant's own generator with
the make target's ``SEED`` and played no part in any choice.

Loss budget
~~~~~~~~~~~

An ideal 1 ms correlation at 40 dB-Hz has a coherent signal-to-noise ratio
of 10, but the search grid loses part of it in three ways. A code phase
between two lags splits the correlation peak, which at two points per
chip costs up to 2.5 dB (a quarter chip off the nearest lag) and 1.1 dB on
average. A Doppler between two bins costs up to 0.9 dB (250 Hz off) and
0.3 dB on average. A data-bit change inside the snapshot, in about one
trial in ten, cancels part of one block. ``make acq-budget`` runs the
floating-point chain with each of the three taken out in turn, on the same
noise (1,000 trials from seed 101, standard error about 0.5 %):

==========================  ========
Losses left in              Detected
==========================  ========
all three                   96.9 %
all but the code phase      98.0 %
all but the Doppler         98.3 %
all but the data bits       97.4 %
none of the three           99.0 %
==========================  ========

The plan's budget of 98.6 % took the straddle loss as recovered by the
matched replica. It is not. The replica makes the correlation at a lag
equal to that of an ideal correlator at the same lag, but with lags half a
chip apart the triangle of the correlation still falls by a quarter at
the worst code phase, and no replica can change that. The Doppler
scalloping and the data bits were left out of that budget too, and each
of the three costs about as much detection as the others. Quantization,
the remaining loss, is 0.07 dB (see below).

The data-bit loss cannot be recovered without changing the blocks. The
straddle and scalloping losses could in principle be recovered in part by
looking at two lags and two bins together, because the signal energy that
a cell misses sits in its neighbours. The next section shows that the
statistics we tried do not recover a significant part of it.

Peak statistic
~~~~~~~~~~~~~~

The tracker ranks cells by the cell value alone. ``make acq-peaks``
applies candidate statistics to the same fixed-point searches, and a trial
is a detection for a statistic when its largest value lies within one lag
and one bin of the truth (on every trial the study also checks that the
model's tracker puts its first peak at that largest value). With ``v[b,
t]`` the cell value at bin ``b`` and lag ``t`` (lags wrapping), the two
candidates that a ranking stage would add are

* ``w[b, t] = v[b, t] + floor(max(v[b, t - 1], v[b, t + 1]) / 2)``, the cell
  plus half its larger lag neighbour, which needs a few registers, and
* ``floor((w[b, t] + w[b - 1, t]) / 4)``, reported at the bin with the
  larger ``w``, which also takes in the previous bin and needs two line
  banks of 2,048 × 32.

A screening of seven candidates (``make acq-peaks ACQ_TRIALS=500
ACQ_SEEDS=2``, trials 0 to 499 of seeds 101 and 102, 1,000 in all) gave
the previous-bin value 978 detections against 971 for the cell, with 14
trials gained and 7 lost, and a first check on 400 other trials (trials 0
to 199 of seeds 103 and 104) gave 387 each, with 6 gained and 6 lost. So
we decided on a paired test on 4,000 trials that played no part in the
choice: trials 0 to 999 of each of seeds 201 to 204, every one of them
counted, each searched once in fixed point and judged by all three
statistics. A trial that one statistic detects and the cell alone misses
is gained, and the reverse is lost. The gain is tested with the exact
two-sided McNemar test (a binomial test of the gained trials among the
discordant ones, with probability one half) at the 5 % level, and we keep
the simplest statistic whose gain is significant.

==============================  ========  =======  ====================  ============  ====
Statistic                       Detected  Rate     Seeds 201 to 204      Gained, lost  p
==============================  ========  =======  ====================  ============  ====
``v``, the cell alone           3,866     96.65 %  971, 967, 964, 964
``w``, the lag neighbour        3,878     96.95 %  975, 966, 967, 970    37, 25        0.16
``(w[b] + w[b - 1]) / 4``       3,878     96.95 %  978, 966, 966, 968    58, 46        0.28
==============================  ========  =======  ====================  ============  ====

The standard error of each rate is 0.28 %. Neither gain is significant,
so the engine keeps the cell alone and needs neither a ranking stage nor
line banks. The figures come from ``make acq-peaks ACQ_SEED=201
ACQ_SEEDS=4 ACQ_TRIALS=1000 ACQ_VARIANTS=cell,lag_half,previous_bin``,
which took 26 minutes in three processes.

The modeled detection rate is therefore 96.65 % (standard error 0.28 %)
on held-out trials, short of the 98 % that we set as the model's margin
for the specification's 95 of 100. At that rate a test of 100 trials
reaches 95 about 88 % of the time. The floating-point budget above shows
why a statistic of noncoherent values cannot do much better, because a
statistic that flattens the response over code phase and Doppler pays for
it on signals that sit on a lag and a bin. Recovering more would need
coherent values of neighbouring bins, which means keeping the complex
outputs of a whole bin (four blocks), or a finer grid.

Noise floor and false alarms
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A noise-only cell is the sum of four squared magnitudes of complex
Gaussian noise, so a cell over the noise floor follows the Gamma
distribution of shape 4 and scale 1/4, and a cell exceeds ``x`` floors
with probability

``P(x) = exp(-4x) (1 + 4x + (4x)^2 / 2 + (4x)^3 / 6)``.

``make acq-noise`` (64 noise-only searches of 41 bins, codes 1 to 32 in
turn, seed 101) counts the cells above each level on the fixed-point chain
and compares them with ``P``:

=====  ==================================  =========
Level  Cells above, of 5,373,952           Expected
=====  ==================================  =========
2.0    227,428                             227,749
3.0    12,414                              12,316
4.0    467                                 501
4.5    81                                  94
5.0    18                                  17
5.5    0                                   3
=====  ==================================  =========

The tail follows ``P`` as far as it can be measured. The largest cell of
a search is 4.70 floors on average (standard deviation 0.32) and 5.44 at
most. A limit for "no satellite" is therefore a false-alarm bound. By the
union bound over the 83,968 cells of a 41-bin search, a limit of 6 floors
(``P(6) = 9.9e-8``) is passed by noise alone in at most 0.83 % of
searches, the smallest limit on a 0.1 grid that stays within 1 %. The
handover test (``acq_handover``) fails when any peak of its absent PRN
reaches that limit, and it requires every present satellite's first peak
to pass it. Cross-correlation with the three 45 dB-Hz satellites of that
test adds at most about 0.13 floors per satellite to a cell of the absent
code (C/A cross-correlation is at most -23.9 dB). The bound does not cover
that, and the margin of the limit over the largest noise cell absorbs it.

Structured errors
~~~~~~~~~~~~~~~~~

The chain adds no fixed spur at any lag. A structured error of the
replica, the decimation or a DC offset would raise the mean cell value at
the same lags in every noise-only search, and averaged over such searches
the cell values at lags 0 to 3 (1.007, 1.007, 0.998 and 0.981 floors)
stay within the spread of the other lags (standard deviation 0.013).
``make acq-noise`` also finds the largest value of a noise-only search
spread over the line (1 of 64 searches within three lags of lag 0, where
0.2 are expected). Earlier runs had three misses of PRN 30 with a false
peak at lag 1 or 2. Each of them comes back with the signal taken out and
in the floating-point chain alike, so it comes from the noise of that
trial and not from the chain.

Figures
~~~~~~~

The loss figures come from ``make acq-model ACQ_SEED=1`` (1,000 trials,
k = 2), which takes a few minutes and prints every miss.

===========================================  ==============================  ==========
Figure                                       Result                          Target
===========================================  ==============================  ==========
fixed-point loss against floating point      0.073 dB, standard error 0.005  below 0.3 dB
part of it from the requantization           0.071 dB, standard error 0.005
part of it from mixer, FFTs and product      0.002 dB, standard error 0.001
saturated frames or product points           none in 1,000 searches
===========================================  ==============================  ==========

``python3 dv/acq/acq_study.py --quick`` runs 20 trials and the model's own
checks (FFT against a double-precision DFT, the tracker against a
cell-by-cell run, and the segment geometry). ``python3
dv/acq/fft_vectors.py FOLDER`` writes the FFT testbench's frames:
``frames.txt`` lists each frame's number, direction, mask, idle cycles
before it, expected overflow flag and name, and ``forward_in.hex``,
``forward_out.hex``, ``inverse_in.hex`` and ``inverse_out.hex`` hold one
point per line as hex I and Q, frames in order, outputs in stream order.
