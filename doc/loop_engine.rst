Loop engine
===========

The loop engine closes the carrier and code loops of every channel in
hardware loop mode. It sits on the record path between the correlator and
the record writer. Every dump of a hardware-loop channel runs a fixed
microprogram on a pipelined datapath with one CORDIC, one multiply-accumulate
unit (MAC), a reciprocal seed unit and a logarithm unit, sends an NCO
command back to the correlator and stores the channel's loop state. The
record leaves with the loop results added. Everything below is exact
integer arithmetic, so a model written from this document matches the RTL
bit for bit. The arithmetic units themselves are defined in `Arithmetic
units`_ at the end.

Notation: ``>>>`` is an arithmetic shift right (rounding toward minus
infinity), ``MAC(a, b, s, c)`` is ``c + round(a * b / 2^s)`` exactly as the
MAC defines it, and ``x[h:l]`` is a bit field of a two's-complement value.

Items
-----

Items arrive from the correlator in visit order on ``item_*`` (type
``mgb_loop_item_t``) and are handled one at a time, in order.

==============================  ==================================================
Item                            Handling
==============================  ==================================================
loop-init                       rewrites the channel's loop state, makes no record
dump, ``hw_loop = 1``           full update or short path, one command, one record
dump, ``hw_loop = 0``           record with beat 7 bits 63:16 forced to zero
measurement, ``hw_loop = 1``    record with beat 6 set to the loop status
measurement, ``hw_loop = 0``    record with beat 6 forced to zero
event                           record passed unchanged
==============================  ==================================================

The record type comes from the record header (``rec_type``), and every
record keeps its ring and all fields not named here. A dump takes the
short path when its flags have bit 0 (invalid) or bit 2 (truncated) set.
Every other dump of a hardware-loop channel, saturated or not, makes a full
update. A dump uses the ``profile`` and ``int_periods`` fields of its item,
so a channel always runs with the profile and integration length of its
configuration.

A measurement record shows the loop state after every item ahead of it, so
the measurement of a visit reports the status after the same visit's dump.

Tap operands
------------

The loops use tap 1 as early, tap 2 as prompt and tap 3 as late. Taps 0
and 4 are not used. The early tap must have the larger code offset (for
example +64 and -64 for taps 1 and 3, a spacing of half a chip), because
a positive early-minus-late difference speeds the code up.

Each 28-bit accumulator value ``X`` (I or Q of taps 1 to 3, from record
beats 3 to 5) is scaled to a 23-bit operand

``v = clamp(X >>> tap_shift, -(2^22 - 1), 2^22 - 1)``

where ``tap_shift`` (0 to 7) comes from the profile. We write
``(iE, qE)``, ``(iP, qP)`` and ``(iL, qL)`` for the scaled early, prompt
and late values. With ``tap_shift = 0`` nothing clamps below about 46,000
samples per integration, so a 1 ms integration at 40.96 Msps needs no
shift, and a 20 ms integration at that rate needs ``tap_shift = 5``.

Discriminators
--------------

**Costas.** ``eP`` is the angle of the CORDIC with ``x = iP``, ``y = qP``
and ``four_quadrant = 0``, a signed 16-bit value in units of 2^-16 cycle
between -0x4000 and +0x4000. When ``iP = qP = 0`` the angle is replaced
by 0. A positive ``eP`` means the replica carrier phase lags the signal.

**Frequency (FLL cross-dot).** The state holds the prompt of the last full
update ``(iO, qO)`` and a valid bit, and the sums ``SC`` and ``SD`` of the
cross and dot products of the FLL window so far with their pair count
``J``. With the new prompt:

* ``X1 = MAC(iO, qP, 0, SC)``, ``CROSS = MAC(-qO, iP, 0, X1)``
* ``X2 = MAC(iO, iP, 0, SD)``, ``DOT = MAC(qO, qP, 0, X2)``

so ``CROSS = SC + iO qP - qO iP`` and ``DOT = SD + iO iP + qO qP``. An
update is *measured* when the stored prompt is valid and the dump is
continuous (see `Period index and continuity`_), so one-period search
integrations are measured too. A pair of integrations of different
lengths (at the start and end of a search, and at a realignment) measures
the advance between their centres, which are not ``N`` periods apart. The
FLL takes that error as it comes. It is gated off in lock, which is where
searches and realignments happen, in a profile that sets ``fll_gate``. A measured update adds
its pair to the window, ``J' = J + 1``. When ``J' >= M`` the window
ends: the angle of ``(DOT, CROSS)`` is ``eF`` and ``SC``, ``SD`` and
``J`` restart from zero. Otherwise ``eF = 0`` and ``SC' = CROSS``,
``SD' = DOT``. The test is ``J' >= M`` rather than equality so that a
window open when software lowers ``fll_window`` ends at its next pair.

Every other dump sets ``eF = 0``. One that is not continuous clears
``SC``, ``SD`` and ``J``. A short path, and a continuous full update that
is not measured because its stored prompt is invalid, leave them as they
are. So an invalid integration drops only the two pairs it belongs to,
and a window still fills when invalid dumps come regularly (one every
5 ms, for example), only more slowly.

The window is ``M = 2^w`` pairs with ``w`` taken from the profile's
``fll_window``: 0, 2, 3 and 4 give ``w`` equal to the field, a write of 1
gives ``w = 2`` and a write of 5 to 7 gives ``w = 4``. A window of two
pairs is refused because one bit change between its prompts turns one
of its two products around and cancels the signal.

For the angle, ``CROSS`` and ``DOT`` are scaled by one common shift. A
negative value is replaced by its one's complement (``-1 - v``), the two
results are ORed, ``n`` is the bit length of that (0 for zero), and
``k = max(0, n - 22)``. The CORDIC gets ``x = DOT >>> k``,
``y = CROSS >>> k`` and ``four_quadrant`` equal to the profile's
``fll_wide`` bit, both within -2^22 to 2^22 - 1. ``eF`` is replaced by 0
when ``CROSS = DOT = 0``. It is the mean phase advance from one
integration to the next over the window, in units of 2^-16 cycle.

The frequency gain ``KF`` is per cycle of ``eF``, so the integration time
drops out of the FLL term, and it is applied once per window with its
shift reduced by ``fll_window``, so that the FLL's bandwidth does not
depend on ``M``. A profile must have ``KF.s`` at least ``w``.
When it has not, the shift is taken as 0.
With the profile's ``fll_gate`` bit set, the FLL term is dropped
(``eF`` is not applied, though it is still reported) when the PLL lock
flag computed by the same update is set. `Pull-in from an acquisition
estimate`_ explains the window, the whole-cycle angle and the gate.

**Early minus late.** ``ME`` and ``ML`` are the CORDIC magnitudes of
``(iE, qE)`` and ``(iL, qL)`` (``four_quadrant = 0``, the angle is unused).
With ``S = ME + ML`` and ``DIF = ME - ML``, the normalized discriminator

``D ~ 2^14 (|E| - |L|) / (|E| + |L|)``

is formed with no divide:

#. The reciprocal unit takes ``S`` and gives ``p``, ``m`` and ``r0``.
#. ``EN = MAC(m, -r0, 8, 2^24)`` (the Newton factor ``2 - m r0``, Q.23)
#. ``Q0 = MAC(DIF, r0, 15, 0)``
#. ``D = MAC(Q0, EN, 9 + p, 0)``

``D`` is replaced by 0 when ``S = 0``. It is a signed value in units of
2^-14 and lies within -16384 to +16384. The CORDIC gain is common to
``ME`` and ``ML`` and cancels. For a triangular correlation and an
early-late spacing of ``d`` chips, the code error is
``tau = (1 - d/2) D / 2^14`` chips, positive when the replica lags.

Loop filters
------------

The filters work on extended rates: a carrier or code rate with 16 more
fraction bits, so one unit is 2^-16 of a rate LSB (2^-48 cycle or chip per
sample). The state holds the carrier frequency integrator ``VEL``, the
acceleration integrator ``ACC``, the code integrator ``BASE`` and the
carrier rate ``FREF`` at which ``BASE`` was set, all 64 bits signed except
``FREF`` (32 bits signed).

Every gain is a 16-bit profile field with a mantissa ``g.m`` (bits 9:0,
unsigned) and a shift ``g.s`` (bits 15:10), applied to a discriminator
``e`` as ``MAC(g.m, e << 8, g.s, c)``. The gain is thus
``g.m * 2^(8 - g.s)`` extended units per discriminator LSB.

A full update computes, in this order of dependence:

======  ==============================================================  ====================
Name    Operation                                                       Meaning
======  ==============================================================  ====================
VA      ``VEL + ACC`` (64-bit, wrapping)                                sum of integrators
FNEW    ``MAC(K1.m, eP << 8, K1.s, VEL)``                               new extended carrier
T1      ``MAC(K2.m, eP << 8, K2.s, VA)``                                first part of VEL'
ACC'    ``MAC(K3.m, eP << 8, K3.s, ACC)``                               new ACC
VEL'    ``MAC(KF.m, eG << 8, max(0, KF.s - w), T1)``                    new VEL
F       ``FNEW[47:16]``                                                 new carrier rate
DF      ``F - FREF`` (33 bits, signed)                                  carrier change
AID1    ``MAC(A.m, DF[7:0], A.s, BASE)``                                aiding, low part
AID2    ``MAC(A.m, DF >>> 8, A.s - 8, AID1)``                           aiding, high part
RNEW    ``MAC(C1.m, D << 8, C1.s, AID2)``                               new extended code
BASE'   ``MAC(C2.m, D << 8, C2.s, BASE)``                               new BASE
R       ``RNEW[47:16]``                                                 new code rate
======  ==============================================================  ====================

``DF[7:0]`` enters the MAC as an unsigned value, and ``DF >>> 8`` as a
signed 25-bit value. ``eG`` is ``eF``, or 0 when ``fll_gate`` is set and
the new PLL lock flag is set. ``A`` is the aiding ratio (``A.m`` 24 bits unsigned,
``A.s`` from 8 to 63). The rates ``F`` and ``R`` are taken modulo 2^32.

So the carrier loop is a PLL with proportional gain ``K1``, an integrator
``VEL`` fed by ``K2`` and by the FLL gain ``KF``, and, when ``K3`` is not
zero, a second integrator ``ACC`` that makes it third order. ``K3 = 0``
gives the second-order PLL, and ``KF = 0`` switches the FLL assistance
off. The code loop is a first-order DLL (``C2 = 0``) or second-order DLL
plus carrier aiding, ``R = BASE + ratio * (F - FREF) + C1 D`` in extended
units. The outputs use the integrators as they stood before the update,
which adds one update of delay inside the filter and changes its noise
bandwidth by well under 1% for ``Bn T`` up to 0.02.

Pull-in from an acquisition estimate
------------------------------------

The acquisition hands a channel over with a carrier within half a
Doppler bin (250 Hz) and a code phase within half a lag (a quarter chip)
of the truth. From every such start, with data bits on, the loops must
reach PLL lock within a stated time, keep the lock when software then
switches the channel to its tracking profile, and go on to bit sync. The
PLL alone pulls in over a few tens of hertz, so the FLL has to bring the
carrier there first.

**Why a single pair does not do.** A data-bit change between the two
prompts of a pair turns that pair's product around. With ``fll_wide``
clear the angle is folded into half a cycle, so that this does not
matter, and the pull-in range is a quarter cycle per integration
(250 Hz at 1 ms). That is exactly the handover range, and near its edge
the noise folds the angle over and the FLL stalls (at 40 dB-Hz the angle
of one pair has about 0.07 cycle of noise). With ``fll_wide`` set the
angle covers the whole cycle (500 Hz at 1 ms), but every bit change then
kicks the FLL by half a cycle times ``KF``, 20 Hz for a 10 Hz FLL, which
keeps the PLL from locking.

**Design.** The pull-in profile combines three settings of the FLL, all
defined under `Discriminators`_ and `Loop filters`_:

* A window of ``M = 2^fll_window`` pairs. The cross and dot products are
  summed over the window and the angle is taken once, at its end. A
  turned-around product only shortens the sum and leaves its angle alone,
  as long as fewer than half of the window's pairs hold a bit change,
  and with ``M N < Nb`` a window holds at most one. The gain is applied
  once per window with ``M`` times the weight, so the FLL's bandwidth
  does not depend on ``M``.
* The whole-cycle angle (``fll_wide = 1``), so the range is half a cycle
  per integration, twice the handover range.
* The gate (``fll_gate = 1``). The FLL's term is dropped while the PLL
  lock flag is set. A 10 Hz FLL has several hertz of frequency noise at
  40 dB-Hz, enough to keep a 15 Hz PLL from locking, so the FLL pulls the
  carrier in, the PLL takes over at lock and its tracking sees neither the
  FLL's noise nor its bit changes. The FLL comes back when the lock is
  lost.

Bit synchronization starts at PLL lock, so its one-period search
integrations run with the FLL gated off. Pairs of integrations of
different lengths (at the start and end of a search, and at a
realignment) measure the advance between centres that are not ``N``
periods apart, and an ungated FLL takes that error as it comes.

Once the PLL is locked, software switches the channel to its tracking
profile (no FLL) with a commit. The loop-init of the commit starts the
filters from the rates it is given and sets ``ACC`` to 0, so a
third-order loop on a Doppler ramp goes through its ramp transient again
after the switch. Software should give the commit the carrier rate in
force and the code rate aided from it (the chip rate times one plus the
carrier over the carrier frequency), not the code rate in force, which
carries the DLL's last proportional step into ``BASE``. The example
pull-in profile is under `Profiles`_.

**Study and bound.** ``make pull-in-study`` runs the loops on such
starts in floating point (200 trials for each start of -250, -240, -150, +150, +240 and +250 Hz,
code errors up to a quarter chip, data bits at random edges, 40 dB-Hz,
1 ms integrations, lock filter shift 4 and lock fraction 38, 3 s per
trial). It compares the folded and the wide FLL on single pairs with the
windowed one, with and without the gate. With the example's windowed and
gated FLL and a 15 Hz second-order PLL, every trial reached a PLL lock
that lasted, 95% of them within 380 ms and all within 790 ms. With an
18 Hz third-order PLL, 95% locked within 850 ms and all within 1,940 ms.
In every trial the loop held the carrier within 25 Hz after a switch to
the tracking profile (no FLL) 100 ms after the lock. The folded FLL
stalls at the edge of its range: from 240 and 250 Hz it takes up to
2.6 s, and a quarter to a half of those trials lose the carrier after the
switch, having locked on a false frequency. The wide FLL on single pairs
is kicked by every bit change and gives a lasting lock in only 34 to 44%
of trials, and the windowed one without the gate keeps enough noise in
lock to take up to 2.6 s.

With code errors up to half a chip (``PULL_IN_ARGS="--schemes gated
--code 0.5"``) the windowed and gated FLL locked every trial, 95% within
420 ms and all within 690 ms with the second-order PLL, and 95% within
850 ms and all within 1,710 ms with the third-order one. The study does
not model the DLL's discriminator. It lets the code error decay with the
time constant of a 2 Hz first-order DLL and takes the prompt's loss as
``1 - |tau|`` for a code error ``tau`` in chips.

The study holds the carrier after the switch but does not model the lock
flag or bit sync. Both are measured on the reference model, which is bit
exact with the engine, by the pull-in sweep of ``make loop-model`` (the
front-end model at 40 dB-Hz with data bits, starts of -250, -125, 0,
+125 and +250 Hz and code errors of -0.5, 0 and +0.5 chip, the switch to
the 1 ms tracking profile 100 ms into a lasting lock, 1.3 s of tracking
after it). For each run the sweep prints the start of the lasting lock
(``lock_ms``), the number of measurements after the switch with the lock
flag clear (``unlocked_after_switch``), the last of them
(``last_unlocked_ms``) and the first with bit sync
(``sync_after_switch_ms``). Over ``make loop-model`` with ``SEED`` 22, 1,
2 and 3 (60 runs of each PLL order) they are:

=============================================  =================  ==================
Figure                                         Second-order PLL   Third-order PLL
=============================================  =================  ==================
Lasting PLL lock from the start                21 to 488 ms       19 to 1,268 ms
Last clear lock flag after the switch          1 to 48 ms         1 to 236 ms
Flag set in every measurement from 250 ms on   every run          every run
Bit sync after the switch                      149 to 422 ms      183 to 507 ms
=============================================  =================  ==================

The loop-init of the switch clears the lock flag, so the flag is clear in
the first updates after it. One third-order run (seed 22, +250 Hz and
-0.5 chip) reaches bit sync 507 ms after the switch, and the sweep fails
it because it checks bit sync within 500 ms. Every other run passes.

So with data bits at 40 dB-Hz, a channel started within half a bin of the
carrier and half a chip of the code on the example's pull-in profile
reaches PLL lock within 1 s with the second-order PLL and within 2.5 s
with the third-order one. After a switch to the tracking profile its lock
flag is set again within 250 ms. These bounds are not derived beyond the
runs above. Every run meets the lock bounds and the 250 ms after the
switch.

Bit sync after the switch has no bound in time, because it depends on the
data. The loop-init of the commit clears the histogram, and sync comes
with the ``sync_threshold``-th data-bit change counted while the PLL lock
flag is set (see `Bit synchronization and data bits`_), the eighth with
the example's ``H = 8``. With 20 ms bits in runs of four equal bits, for
example, a change comes every 80 ms, so sync comes 560 to 640 ms after
the lock flag is set again. With random bits half the bit edges carry a
change, so the eighth change comes 320 ms after the relock on average,
and later than 500 ms after the switch in about 2 to 3% of switches (the
chance of fewer than eight changes in the 24 or 25 bit edges after the
relock).

Period index and continuity
---------------------------

The state keeps the period index of the last dump and a valid bit for it,
and the length ``E`` in code periods that the channel's next integration
will have. ``E`` follows the command of the last dump: the command's
``int_count`` when it has ``has_command = 1`` and ``align = 1``, and
``int_periods`` otherwise (see `Commands`_). For a dump with period index
``pi``, ``d = (pi - last) mod 2^16`` is the length of its integration.
The dump is continuous when the stored index is valid and ``d = E``, and
a continuous dump is *short* when ``d < int_periods``. Every
hardware-loop dump, full or short path, then stores its own ``pi``, sets
the valid bit and stores the ``E`` of its own command. The per-dump
counters (bit position, C/N0 window) follow continuity, not a count of
dumps. With hardware loops the correlator makes a dump at every boundary,
invalid ones included, and applies every command with ``has_command = 1``,
so continuity fails only after a loop-init.

Short path
----------

A short-path dump (invalid or truncated) updates no filter, lock filter,
lock flag or C/N0 estimate. It:

* clears the lock group (``GI``, ``GQ`` and ``GL``);

* clears the stored prompt's valid bit and keeps the FLL window (``SC``,
  ``SD`` and ``J``), so the next full update is a PLL-only update
  (``eF = 0``) that adds no pair and stores a fresh FLL reference;
* rescales ``ACC`` when its integration is short, because the next
  integration is ``N`` periods long (see the gains of short
  integrations under `Bit synchronization and data bits`_);
* stores the period index and advances or resets the bit position as any
  dump does;
* leaves the C/N0 window as it is (a window that is full is evaluated at
  the next full update);
* marks the current data bit bad;
* sends a command with ``has_command = 0`` and writes zero into the
  record's loop results.

Lock detectors
--------------

**Powers.** A full update forms the powers of its lock operands
``(iK, qK)``:

* ``KI = MAC(iK, iK, 16, 0)`` and ``KQ = MAC(qK, qK, 16, 0)``
* ``LP = KI + KQ`` (about ``(I^2 + Q^2) / 2^16``) and ``LD = KI - KQ``
  (about ``(I^2 - Q^2) / 2^16``)

On an update of ``N`` periods the lock operands are the prompt. During the
edge search they sum the prompts of ``N`` periods (see below). A lock test filters the two powers with the
profile's ``lock_shift`` (0 to 7) as 32-bit signed values:

``FP' = FP + ((LP - FP) >>> lock_shift)`` and
``FD' = FD + ((LD - FD) >>> lock_shift)``.

**PLL lock.** ``LK = MAC(lock_fraction, -(FP' >>> 5), 0, (FD' >>> 5) << 6)``,
and the PLL lock flag is set to ``LK >= 0``. This is
``FD' >= (lock_fraction / 64) FP'``, the usual test of the filtered
``cos 2 phi`` against a threshold, done by multiplication.

**Lock on short integrations.** A one-period integration has ``1/N`` of
the amplitude of the ``N``-period one that the profile was set up for. Its
powers fall to a few LSB at the tap shift of a long integration (5 at
20 ms), and its signal-to-noise ratio is ``N`` times lower, so at 30 dB-Hz
and 1 ms the filtered ratio stays under any useful threshold. The lock test
therefore runs on ``N`` periods during the edge search. The state holds a
lock group: the sums ``GI`` and ``GQ`` of the prompts of the short
integrations so far (28 bits signed) and their length ``GL`` in periods.
A full update whose integration is short (continuous with ``d < N``)
forms ``GI + iP``, ``GQ + qP`` and ``GL + d``:

* When ``GL + d >= N`` the group is complete. The lock operands are
  ``iK = clamp(GI + iP)`` and ``qK = clamp(GQ + qP)``, with the clamp to
  ``-(2^22 - 1)`` and ``2^22 - 1`` of the tap operands, the lock test runs
  and the group restarts from zero.
* Otherwise the sums and the length are stored, and the update makes no
  lock test: ``FP``, ``FD`` and the PLL lock flag keep their values.

Every other full update (not continuous, or of ``N`` periods) runs the
lock test on its own prompt, ``iK = iP`` and ``qK = qP``, and clears the
group, and so does a short path and a loop-init. The group sums a bit
change with the rest (the search does not know the edge yet), exactly as
the ``N``-period integrations before the search did, so the lock flag
during the search reads as it did before it.

**Code lock.** The flag follows the C/N0 estimate with hysteresis. At the
end of each C/N0 window it is set when ``CN0 >= 256 * cn0_threshold`` and
cleared when ``CN0 < 256 * (cn0_threshold - cn0_hysteresis)``, and it
holds otherwise.

C/N0 estimate
-------------

We estimate C/N0 from the prompt's envelope over a window of full
updates. The envelope is the CORDIC magnitude ``MP`` of ``(iP, qP)`` that
the Costas discriminator computes anyway. It does not depend on the
residual carrier phase, so phase wander (from dynamics, for example) is
not taken for noise, and it does not depend on the data bit either.

**Which updates count.** A window holds integrations of one length ``L``,
either ``N = int_periods`` or one period. A one-period integration never
straddles a bit edge, and the edge search of a channel with ``N > 1``
runs on them (see `Bit synchronization and data bits`_). An
``N``-period integration counts only when bit synchronization is off for
the channel (``N = 1``, or the profile's ``bit_period`` is off) or the
stored sync flag is set, because before sync it can hold a data-bit
transition, which takes a random part of its amplitude. A full update is
*countable* when it is continuous (see `Period index and continuity`_),
its length ``L`` is 1 or ``N``, and it is aligned in that sense. Then:

* a countable update opens a new window when the window is empty or holds
  integrations of the other length;
* a continuous update that is not countable (an ``N``-period one before
  sync, or the realigning integration) leaves the window as it is, and so
  does the short path;
* a dump that is not continuous empties the window.

**Window length.** The window holds ``W = 2^v`` updates, with
``v = w + e``, ``w`` being the profile's ``cn0_window`` (0 to 7). When the
profile's ``cn0_extend`` is set, ``e`` is the largest value of 3 or less
with ``2^e L <= 8``, and otherwise 0. For ``w = 5`` with ``cn0_extend``
set:

============  ====  ====  ====  ====  ====  ====
``L`` (ms)    1     2     4     5     10    20
============  ====  ====  ====  ====  ====  ====
updates       256   128   64    32    32    32
span (ms)     256   256   256   160   320   640
============  ====  ====  ====  ====  ====  ====

So short integrations get enough updates for a bounded estimate at
30 dB-Hz. The code lock flag changes only at an evaluation, so it can drop
within an outage only when a window fits in the outage. A profile that
must see an outage of 100 ms at 1 ms leaves ``cn0_extend`` clear (windows
of 32 updates for ``w = 5``) and accepts the wider spread of such windows,
which the tables below do not cover. With noise alone such windows reach
32 dB-Hz in 7.5% of cases and at most 36.9 dB-Hz in 20,000 windows
(``make cn0-study CN0_ARGS="--floor --no-extend --trials 20000"``), so the
code-lock threshold of such a profile must be 38 dB-Hz or more.

**Window sums.** The window keeps its first envelope ``R`` (24 bits), the
sum of the deviations ``DEV = MP - R`` of the later updates ``DS`` (35
bits, signed), the sum of their squares ``SS = sum of MAC(DEV, DEV, 8, 0)``
(50 bits), the count ``COUNT`` (11 bits) and a flag for ``L = 1``. The
update that opens a window sets ``R = MP``, ``DS = SS = 0`` and
``COUNT = 1``. Later countable updates add their ``DEV`` to ``DS`` and
their rounded square to ``SS``, and increment ``COUNT``. The deviations
are of the size of the noise, so the noise power never comes from the
difference of two large sums, and a constant error of the CORDIC
magnitude (it reads a few LSB high) cancels in them.

**Evaluation.** The window is evaluated early in the first full update
after ``COUNT`` reaches ``W``, from the stored sums. That update then
opens the next window if it counts. With ``DM = DS >>> v`` (the mean
deviation), ``E2 = SS >> v`` and ``M = R + DM`` (the mean envelope):

* ``PN = MAC(DM, -DM, 7, 2 E2)``, twice the variance of the envelope
* ``V = MAC(DM, -DM, 8, E2)``, the variance
* ``PS = MAC(M, M, 8, -V)``, the signal power
* ``Q = L(max(PS, 1)) - L(max(PN, 1))``, their ratio in 1/256 dB
* ``CN0 = 0`` when ``Q < 320``, and otherwise
  ``CN0 = clamp(Q - C[(Q - 320) >> 5] + t_offset + O - B[v], 0, 65535)``

where ``L`` is the logarithm unit (1/256 dB), ``t_offset`` is the
profile's ``-10 log10 T`` for ``N`` periods, ``O`` is
``round(2560 log10 N)`` for a window of one-period integrations (0 for
``N``-period ones, ``N`` taken as 20 above 20), ``B`` is the window bias
and ``C`` is the envelope correction, taken as 0 past its last entry.
``CN0`` is in units of 1/256 dB-Hz. The window is then empty and the code
lock flag is updated. Between evaluations ``CN0`` keeps its last value,
and it is 0 after a loop-init.

With the mean envelope ``M`` and the envelope's variance ``V`` of a
window, ``V`` only holds the noise along the signal, half of the noise
power, so the noise power is ``2 V`` and the signal power ``M^2 - V``.
That holds at a high signal-to-noise ratio. Nearer the noise the envelope
of signal plus noise reads high (it is Rice distributed), and with noise
alone ``Q`` tends to 1.24 dB (``M^2 = (pi / 4) (M^2 + V)``). The
correction ``C`` undoes this: with the prompt's true signal-to-noise ratio
``rho``, the mean envelope gives
``Q(rho) = 10 log10((2 r - 1) / (2 (1 - r)))``, where
``r = (pi / 4) e^(-rho) ((1 + rho) I0(rho / 2) + rho I1(rho / 2))^2 / (1 + rho)``
and ``I0``, ``I1`` are modified Bessel functions. Entry ``k`` of ``C``
(128 entries of 12 bits) is ``Q - 10 log10(rho)`` in 1/256 dB at the
middle of the step, ``Q = (320 + 32 k + 16) / 256`` dB, so the steps are
1/8 dB wide from 1.25 dB on. The entries fall from 2362 to 6. The noise
estimate of a window has ``W - 1`` degrees of freedom, and ``B[v]`` takes
out the mean of its logarithm at high C/N0,
``B[v] = round(2560 / ln 10 * (ln(W / 2) - psi((W - 1) / 2)))`` with the
digamma function ``psi``. ``C``, ``B`` (``WindowBias``, ``v`` of 0 to 10)
and ``O`` (``LengthOffset``, ``N`` of 1 to 20) are generated by
``rtl/loop/gen_loop_tables.py``:

====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====
v     0     1     2     3     4     5     6     7     8     9     10
====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====
B     0     2183  730   315   148   72    35    17    9     4     2
====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====

**Accuracy.** The error of one window's estimate, from ``make
cn0-study CN0_ARGS=--floor`` (2,000 windows for each entry,
``cn0_window = 5`` with ``cn0_extend`` set, prompts
with the specified arithmetic including the CORDIC, bit-aligned
integrations, each length at its tap shift of 0, 1, 2, 3, 4 and 5, and no
phase error), as bias and standard deviation in dB. For windows of
``N``-period integrations:

===========  ===========  ===========  ===========  ===========  ===========
``N`` (ms)   30 dB-Hz     35 dB-Hz     40 dB-Hz     45 dB-Hz     50 dB-Hz
===========  ===========  ===========  ===========  ===========  ===========
1            -0.18, 1.94  +0.01, 0.58  +0.02, 0.44  -0.01, 0.41  +0.01, 0.39
2            -0.04, 1.05  +0.01, 0.64  -0.01, 0.59  +0.02, 0.57  +0.02, 0.54
4            -0.05, 1.05  +0.03, 0.85  +0.02, 0.82  +0.01, 0.79  -0.01, 0.78
5            -0.02, 1.43  +0.03, 1.19  -0.02, 1.12  -0.01, 1.12  +0.02, 1.14
10           +0.01, 1.26  +0.03, 1.19  -0.02, 1.12  -0.01, 1.13  +0.02, 1.11
20           +0.01, 1.21  +0.01, 1.15  +0.02, 1.12  +0.00, 1.14  -0.01, 1.13
===========  ===========  ===========  ===========  ===========  ===========

For windows of the edge search's one-period integrations (256 updates) at
the tap shift of each ``N`` (``make cn0-study CN0_ARGS=--search``, 2,000
windows for each entry):

===========  ===========  ===========  ===========  ===========  ===========
``N`` (ms)   30 dB-Hz     35 dB-Hz     40 dB-Hz     45 dB-Hz     50 dB-Hz
===========  ===========  ===========  ===========  ===========  ===========
2            -0.21, 2.25  +0.01, 0.57  -0.00, 0.43  -0.00, 0.41  +0.02, 0.38
4            -0.14, 1.79  -0.03, 0.57  -0.01, 0.43  -0.02, 0.40  +0.01, 0.39
5            -0.10, 2.04  +0.03, 0.58  +0.01, 0.44  +0.00, 0.40  +0.01, 0.38
10           +0.07, 1.34  +0.04, 0.57  +0.01, 0.44  +0.02, 0.40  +0.02, 0.39
20           +0.29, 1.62  +0.13, 0.56  +0.07, 0.44  +0.02, 0.40  +0.03, 0.38
===========  ===========  ===========  ===========  ===========  ===========

At tap shift 5 a one-period envelope is only about 200 LSB above the noise
at 30 dB-Hz, where the CORDIC's truncation is a larger part of it, hence
the +0.29 dB. The spread falls as ``1 / sqrt(W)`` where the prompt is well
above the noise. At 30 dB-Hz a window of one-period updates cannot
always tell the signal from noise, and it then reads 0 (``Q < 320``). The
1 ms entry has 4 windows at 0 in 2,000 and the search table 17 in its
10,000 at 30 dB-Hz, and no other entry has any. Both tables count them in
their bias and spread. The other windows lie from -6.0 to +4.0 spreads
about their bias at 30 dB-Hz, and from -4.0 to +4.6 spreads from 35 dB-Hz
up, in both tables.
With noise alone (``make cn0-study CN0_ARGS=--floor``), 0.4% of the
windows reach 30 dB-Hz at 1 ms (8 of 2,000) and none reaches 32 dB-Hz,
and from 2 ms on none reaches 30 dB-Hz. A residual phase error does not
enter the envelope. Amplitude wander from one integration to the next
does count as noise, so a test states the wander its prompt has.

**Bound.** The C/N0 of the prompt is the signal's C/N0 less the
correlator's losses, which are the carrier table's loss for a prompt
(specification, "Carrier NCO"), the sample quantization and the code
offset of the prompt. A window that reads 0 says only that it could not
tell the signal from noise, so it is left out of a mean. Against the
prompt's C/N0, the mean of ``K`` windows that do not read 0 is within
0.3 dB (0.6 dB at 30 dB-Hz) plus three times the spread of the tables
over ``sqrt(K)``, for every entry of both tables, ``cn0_window = 5`` and
``cn0_extend`` set, with 3,845 LSB of noise per component of a 1 ms
integration before the tap shift, the level of the study. Three spreads
over ``sqrt(K)`` are three standard errors of the mean, so a mean can
still fall outside by chance, rarely. At lower levels the truncation of
the CORDIC weighs more on the one-period windows of the edge search at
tap shift 5, which then read higher than their table. A single window
that does not read 0 lies within its bias in the table less 4.5 times its
spread and plus five times it from 35 dB-Hz up, and less 6.5 times and
plus five times at 30 dB-Hz.

Counted in a mean, one window at 0 among ``K`` at 30 dB-Hz would lower it
by about ``30 / K`` dB (6 dB for five windows), far past the bound. While
the carrier is tracked, such windows come from one-period integrations
near 30 dB-Hz, and their share rises quickly as the prompt falls. At a
prompt of 30 dB-Hz the study finds 0.2 % of them at 0 (21 of 12,000,
above). In the hardware loops of the C/N0 sweep of ``make loop-model``,
where the 30 dB-Hz satellite gives a prompt of 28.96 to 29.20 dB-Hz, 9 of
its 958 windows with ``N = 1`` read 0 (0.9 %) over ``SEED`` 1 to 40.

The first estimate of a channel with ``N > 1`` comes from its
edge-search window, if the search lasts for one window (256 ms for
``w = 5``), and otherwise one ``N``-period window after sync.

Bit synchronization and data bits
---------------------------------

Bit synchronization is on when the profile's ``bit_period`` ``Nb`` is 2
to 20 and ``int_periods`` ``N`` divides ``Nb``. Otherwise the bit
fields of the state stay zero and the channel never searches. A length
that does not divide the bit (``N = 3`` with ``Nb = 20``, say) cannot
end every integration on a bit edge, and its sums would span several
data bits, so such a profile gets no bit synchronization.

We find the bit edge from sign changes of the prompt between one-period
integrations, the usual histogram method, whatever ``N`` is. A channel
with ``N > 1`` therefore runs one-period integrations while it searches:
from the PLL lock until sync, every command sets the next integration to
one code period. Once the edge is found, the command of the declaring
dump moves the channel's boundaries onto the bit edges, and from there
on it integrates ``N`` periods that start and end on bit edges.

**Bit position.** The state holds the bit position ``pos`` (0 to
``Nb - 1``) of the last dump's boundary. A continuous dump gets
``pos' = pos + d``, minus ``Nb`` if that reaches ``Nb``. A dump that is
not continuous gets ``pos' = 0`` and clears the histogram, the sync flag,
the bit edge and the data-bit fields.

**Search.** A full update searches when bit synchronization is on,
``N > 1``, the PLL lock flag it computes is set and the sync flag it
stores is clear (it neither declares sync nor finds the channel in
sync). Its command has ``align = 1`` and ``int_count = 1``, so the
channel's next integration is one code period long. When the PLL lock
flag is clear the search is given up: the command has ``align = 0`` and
the channel returns to ``N``-period integrations. A short path, whose
command has ``has_command = 0``, also gives one ``N``-period integration.
The histogram keeps its counts, and the search resumes at the next
update whose lock flag is set.

Giving the search up is what lets a channel in trouble recover. On
one-period updates the Costas discriminator works at ``1/N`` of the
signal-to-noise ratio, and at 33 dB-Hz and below it can hang near a
quarter cycle for hundreds of milliseconds, while the ``N``-period loop
pulls the phase back in. The lock test on ``N``-period groups (see
`Lock detectors`_) gives the search up only when the carrier is really
lost, not on the noise of one-period powers. ``ACC`` is rescaled at the
return to ``N`` periods (see the gains of short integrations below), so a
third-order loop on a Doppler ramp comes back with the ramp it had.

**Histogram.** Twenty 4-bit bins count sign changes of the prompt I
between consecutive integrations. A continuous full update, with the
stored prompt valid, the PLL lock flag already set before this dump and no
sync yet, compares the sign bits of ``iO`` and ``iP``. On a change, bin
``pos`` (the boundary between the two integrations) is incremented. When
that bin reaches ``sync_threshold`` ``H``, sync is declared with the bit
edge at ``pos`` if every other bin holds at most ``H / 2`` (that is
``2 * bin <= H``). Otherwise every bin is cleared and counting starts
again. The bins are cleared when sync is declared. ``H`` must be 1 to 15
in a profile that turns bit synchronization on. While the channel
searches, every boundary moves by one period, so every position is seen.
Before the first search integration the boundaries only sit on multiples
of ``N``, and a sign change counted there can come from an edge up to
``N / 2`` periods away. The rule that the other bins stay at or below
``H / 2`` is what rejects such a bin.

**Realignment.** The command of the dump that declares sync has
``align = 1`` and ``int_count = ((delta - 1) mod N) + 1`` whatever the
PLL lock flag that the dump computes, where
``delta = (edge - pos') mod Nb``, taken as ``Nb`` when it is 0. From the
block the command applies in, the channel's next boundary falls
``int_count`` periods later, and every ``N`` periods after that, so a
boundary falls on every bit edge. This assumes a code period of at least
one block, so that no epoch falls between the dump's boundary and that
block. For example, with ``Nb = 20`` and ``N = 4``, the declaring dump is
a one-period integration that starts on the edge, so ``pos' = edge + 1``,
``delta = 19`` and ``int_count = 3``. The next dump ends 4 periods after
the edge and the ones after it end on ``edge + 8``, ``edge + 12`` and so
on.

**Gains of short integrations.** The filter gains assume an integration
of ``N`` periods. The proportional gains ``K1`` and ``C1`` and the FLL
gain ``KF`` act per cycle of phase, per chip or per cycle of phase
advance and need no change, but the integrator gains act per update.
A short dump (continuous with ``d < N``) therefore applies ``K2`` and
``C2`` with their shift increased by ``s`` and ``K3`` with its shift
increased by ``2 s``, each limited to 63, where ``s`` is
``floor(log2(floor(3 N / 2)))``: 1 for ``N = 2``, 2 for 3 to 5, 3 for 6
to 10 and 4 for 11 to 20. For the lengths that divide a 20-period bit
this divides the integrator gains by exactly ``N`` (2 and 4) or by
``N / 1.25`` (5, 10 and 20), so while one-period integrations run the
second-order loop keeps its natural frequency within 12% and its damping
within 11% of the design.

``ACC`` holds the change of ``VEL`` per update, so it is kept in the
scale of the integrations it is applied to: as it stands for a short
integration, it is ``2^s`` times smaller than for an ``N``-period one.
Every hardware-loop dump rescales the ``ACC`` it stores (the filter's
``ACC'`` on a full update, the unchanged ``ACC`` on a short path) by
the change of scale from its own integration to the next one:

* ``ACC' >>> s`` when the dump is not short and the ``E`` it stores is
  less than ``N`` (the start of a search);
* ``ACC' << s`` (64 bits, wrapping) when the dump is short and the ``E``
  it stores is ``N`` (the return to ``N``-period integrations);
* ``ACC'`` otherwise.

The realignment's integration of ``int_count`` periods is short and
uses the one-period scale. Without the rescale a third-order loop on a
Doppler ramp would add the ramp of ``N`` periods at every one-period
update. At 20 ms and 5 Hz/s that is a 100 Hz/s ramp during the search,
enough to lose the lock.

**Data bits.** Before sync the bit sum, the bad mark, the data bit, the
bit-valid flag and the bit count are all zero. Once in sync, every full
update adds ``iP`` to the 32-bit bit sum, and a short-path dump marks the
bit bad. The dump that declares sync is the first of a new bit, so its own
``iP`` is the first term of the sum. When ``pos'`` equals the edge, the bit is
complete: the data bit is the sign bit of the sum (1 for a negative sum),
the bit-valid flag is the inverse of the bad mark, the 8-bit bit count
increments, and the sum and the bad mark restart.

Commands
--------

Every dump of a hardware-loop channel gives exactly one ``cmd_valid_o``
pulse, 41 cycles after its accept, with the dump's channel and header
generation.

===============  ==========================================================
Field            Value
===============  ==========================================================
channel          the dump's channel
generation       the dump's header generation
has_command      1 after a full update, 0 after the short path
carrier_rate     ``F`` (0 when ``has_command = 0``)
code_rate        ``R`` (0 when ``has_command = 0``)
align            1 on a search dump and on the dump that declares bit sync (whatever
                 its PLL lock flag), else 0
int_count        1 on a search dump, as in `Bit synchronization and data bits`_ on the
                 declaring dump, else 0
===============  ==========================================================

The correlator applies the rates from the first block after the dump's
block, and drops a command whose generation is not the channel's.

Loop-init
---------

A loop-init item writes the channel's whole state from its
``carrier_rate`` ``F0`` and ``code_rate`` ``R0``: ``VEL = F0 << 16``
(sign-extended), ``ACC = 0``, ``BASE = R0 << 16`` (zero-extended),
``FREF = F0``, and every other field zero (prompt and period index
invalid, locks, sync and C/N0 cleared). This is also how the state RAM gets
its contents after reset. The first dump after it is a PLL-only update.

Loop state
----------

Each channel owns four 256-bit words of the state RAM, word ``w`` at
address ``4 * channel + w``. Fields not listed are zero.

====  ========  =======================================================
Word  Bits      Field
====  ========  =======================================================
0     63:0      ``VEL``, carrier frequency integrator
0     127:64    ``ACC``, acceleration integrator
0     191:128   ``BASE``, code integrator
0     223:192   ``FREF``
1     22:0      stored prompt I ``iO``
1     45:23     stored prompt Q ``qO``
1     46        stored prompt valid
1     62:47     last period index
1     63        last period index valid
1     68:64     bit position ``pos``
1     73:69     bit edge
1     74        bit sync
1     75        PLL lock
1     76        code lock
1     77        last data bit
1     78        last data bit valid
1     79        current bit bad
1     87:80     bit count
1     119:88    bit sum
1     135:120   ``CN0``
1     143:136   ``E``, length of the next integration
1     193:144   ``SC``, FLL cross sum (signed)
1     243:194   ``SD``, FLL dot sum (signed)
1     248:244   ``J``, FLL pair count
2     31:0      ``FD``
2     63:32     ``FP``
2     87:64     ``R``, first envelope of the C/N0 window
2     122:88    ``DS``, sum of deviations (signed)
2     172:123   ``SS``, sum of squared deviations
2     183:173   ``COUNT``
2     184       window of one-period integrations

3     79:0      histogram, bin ``j`` in bits ``4j+3:4j``
3     107:80    ``GI``, lock group I sum (signed)
3     135:108   ``GQ``, lock group Q sum (signed)
3     140:136   ``GL``, lock group length
====  ========  =======================================================

A full update stores ``(iP, qP)`` with its valid bit. The state words are
written back after every hardware-loop dump, so nothing else is kept
between dumps.

Record fields
-------------

Dump record beat 7 (bits 15:0 keep the period index):

=======  ================================================================
Bits     Field
=======  ================================================================
31:16    ``eP``, Costas phase error, 2^-16 cycle
47:32    ``D``, early-minus-late error, 2^-14
63:48    ``eF``, FLL phase advance per integration over the window, 2^-16
         cycle (0 except at a window end)
=======  ================================================================

All three are zero after the short path and for software-loop channels.

Measurement record beat 6, the loop status after the visit's dump (zero
for software-loop channels):

=======  ================================================================
Bits     Field
=======  ================================================================
15:0     ``CN0``, 1/256 dB-Hz
16       PLL lock
17       code lock
18       bit sync
19       last data bit (1 for a negative bit sum)
20       last data bit valid
21       FLL reference valid (stored prompt valid)
31:24    bit count, modulo 256
36:32    bit position of the last dump
44:40    bit edge
63:45    zero
=======  ================================================================

Profiles
--------

A profile is eight 32-bit words, PROFILE_p_WORDk. The integration time
``T`` that a profile assumes enters ``K2``, ``K3`` and ``t_offset``.

====  ======  ===============  ==================================================
Word  Bits    Field            Meaning
====  ======  ===============  ==================================================
0     15:0    K1               PLL proportional gain
0     31:16   K2               PLL gain into ``VEL``
1     15:0    K3               PLL gain into ``ACC``, 0 for second order
1     31:16   KF               FLL gain into ``VEL``, 0 for no FLL
2     15:0    C1               DLL proportional gain
2     31:16   C2               DLL gain into ``BASE``, 0 for first order
3     23:0    A.m              aiding ratio mantissa
3     29:24   A.s              aiding ratio shift, 8 to 63
4     2:0     tap_shift        operand shift of the taps
4     7:3     bit_period       ``Nb`` in code periods, 0 for no bit sync
4     11:8    sync_threshold   ``H``, histogram count that decides sync
4     14:12   cn0_window       ``w`` of the C/N0 window of ``2^(w + e)`` updates
4     17:15   lock_shift       PLL lock filter shift
4     23:18   lock_fraction    PLL lock threshold in 1/64
4     24      fll_wide         FLL angle over the whole cycle (pull-in)
4     25      fll_gate         FLL only while the PLL lock flag is clear
4     28:26   fll_window       log2 of the FLL window in pairs, 0 to 4
4     29      cn0_extend       C/N0 window longer for short integrations
5     15:0    t_offset         ``-10 log10 T`` in 1/256 dB, signed
5     23:16   cn0_threshold    code lock threshold, dB-Hz
5     27:24   cn0_hysteresis   code lock hysteresis, dB
====  ======  ===============  ==================================================

Other bits and words 6 and 7 are reserved, read back as written and are
ignored.

**Computing the gains.** With sample rate ``fs``, a carrier gain ``G`` in
Hz per cycle of phase error maps to ``V = G * 2^32 / fs`` extended units
per LSB, and a code gain ``C`` in chips per second per unit of normalized
``D`` maps to ``V = C * 2^34 / fs``. Software picks the largest shift
``s`` for which ``m = round(V * 2^(s - 8))`` stays below 1024. The
continuous-time gains are the usual ones:

=================================  =================================================
Loop                               Gains
=================================  =================================================
PLL, second order                  ``wn = Bn / 0.53``, ``K1 = 1.414 wn``, ``K2 = T wn^2``
PLL, third order                   ``wn = Bn / 0.7845``, ``K1 = 2.4 wn``,
                                   ``K2 = 1.1 T wn^2``, ``K3 = T^2 wn^3``
FLL assistance (first order)       ``KF = 4 Bf``
DLL, first order                   ``C1 = 4 Bd (1 - d/2)``
DLL, second order                  ``wn = Bd / 0.53``, ``C1 = 1.414 wn (1 - d/2)``,
                                   ``C2 = T wn^2 (1 - d/2)``
=================================  =================================================

with ``d`` the early-late spacing in chips. The aiding ratio is the chip
rate over the carrier frequency, ``A.m = round(ratio * 2^(16 + A.s))``,
with the largest ``A.s`` that keeps ``A.m`` below 2^24.

**Example, tracking.** GPS L1 C/A at 40.96 Msps, ``T = 1`` ms, a 15 Hz
second-order PLL and a 1 Hz first-order DLL with the early and late taps
half a chip apart:

* ``wn = 28.30``, ``K1 = 40.02``, so ``V = 4196.3``, ``s = 5``,
  ``m = 525``, field 0x160D;
* ``K2 = 0.8010``, ``V = 83.99``, ``s = 11``, ``m = 672``, field 0x2EA0;
* ``C1 = 4 * 1 * 0.75 = 3.0``, ``V = 1258.3``, ``s = 7``, ``m = 629``,
  field 0x1E75;
* ratio 1/1540, ``A.s = 18``, ``A.m = 11155759``;
* no tap shift, bit period 20, ``H = 8``, ``cn0_window = 5`` with
  ``cn0_extend`` (256 updates), lock
  shift 4, lock fraction 38 (0.59), ``t_offset = 7680`` (30 dB), a code
  lock threshold of 32 dB-Hz with 3 dB of hysteresis, which no
  noise-only window reaches (see `C/N0 estimate`_).

=====  ==========
Word   Value
=====  ==========
0      0x2EA0160D
1      0x00000000
2      0x00001E75
3      0x12AA392F
4      0x209A58A0
5      0x03201E00
=====  ==========

**Example, pull-in.** The same profile with FLL assistance of
``Bf = 10`` Hz: ``KF = 40``, ``V = 4194.3``, ``s = 5``, ``m = 524``, so
word 1 becomes 0x160C0000. For pull-in from an acquisition estimate the
angle is taken over the whole cycle on a window of 8 pairs, and the FLL is
gated by the PLL lock flag (``fll_wide = 1``, ``fll_gate = 1``,
``fll_window = 3``), so word 4 becomes 0x2F9A58A0. A 200 Hz error gives
``eF`` near 0.2 cycle at the end of each window and moves ``VEL`` by
about 64 Hz each time. Software switches a channel from this profile to
the tracking one with a commit (see `Pull-in from an acquisition
estimate`_).

Reset
-----

``rst_ni`` clears the item sequencer, the output register and the command
output. ``item_ready_o`` is low while ``rst_ni`` is low and in the first
cycle after it rises. A dump in progress is abandoned without its command
or record. The state RAM is not cleared, and a channel's state is valid
again only after its next loop-init, which every commit and every change
to hardware loops sends.

Issue schedule
--------------

Cycle 0 is the cycle in which a dump is accepted (``item_valid_i`` and
``item_ready_o`` both high). An operation listed in cycle ``n`` has its
``in_valid_i`` high in cycle ``n``, so its result is there in cycle
``n + 17`` (CORDIC), ``n + 4`` (MAC), ``n + 3`` (reciprocal) or ``n + 6``
(logarithm). Every hardware-loop dump runs this schedule whether it takes
the short path or not; the short path only changes what is stored and
sent. The C/N0 evaluation (``PN``, ``V``, ``PS`` and the logarithms) runs
on every dump, and its result is kept only when the stored window is full.

=====  ===================  ============================  ==================
Cycle  CORDIC               MAC                           Other
=====  ===================  ============================  ==================
1                                                         scale taps, read word 1
2      early ``ME``                                       read word 0
3      late ``ML``          ``X1``                        read word 2
4      prompt ``eP``        ``X2``                        read word 3
5                                                         ``DM``, ``E2``, ``O - B[v]``
6                                                         ``M``, lock group sums
7                           ``CROSS``                     lock operands
8                           ``DOT``
11                          ``PN``
12                          ``V``
13                          ``KI``                        normalize ``CROSS``, ``DOT``
14                          ``KQ``
15     frequency ``eF``                                   log of ``PN``
16                          ``PS``
18                                                        ``LP - FP``, ``LD - FD``
19                                                        ``FP'``, ``FD'``
20                                                        ``S``, ``DIF``, log of ``PS``
21                          ``LK``                        reciprocal of ``S``, ``DEV``
22                          ``FNEW``                      ``DS``
23                          ``DEV^2``
24                          ``ACC'``
25                          ``EN``
26                          ``Q0``
27                          ``T1``                        ``SS``, correct ``CN0``
28                          ``AID1``
31                          ``D``
32                          ``AID2``
34                          ``VEL'``
36                          ``RNEW``
37                          ``BASE'``
38-39                                                     write words 3, 2
41                                                        ``cmd_valid_o``, write word 0
42                                                        write word 1, next item
=====  ===================  ============================  ==================

The datapath selects the multiplier operands and the shift of each MAC
operation in the cycle before the one listed, into registers in front of
the MAC, so that no selection sits before the partial products. An
operand that a unit delivers in that same cycle (the prompt angle at 21,
the reciprocal seed at 24, ``Q0`` at 30 and ``D`` at 35) is taken from the
unit's output, and so are the MAC results that go on in their own cycle:
``PN`` and ``PS`` into the logarithm at 15 and 20, ``KQ`` into ``LP`` and
``LD`` at 18, and ``BASE'`` into the write of word 0 at 41. The addend is selected in the listed cycle. Neither moves
any cycle of the table.

The longest chain is the code loop: the early and late magnitudes (cycles
2 to 20), the reciprocal (21 to 24), the Newton factor and ``Q0`` (25 to
30), ``D`` (31 to 35) and ``RNEW`` (36 to 40). The carrier chain
(``eP`` at 21, ``FNEW`` at 26, ``AID2`` at 36) meets it at ``RNEW``. The
command leaves 41 cycles after the accept, 7 cycles inside the 48-cycle
budget. The loop testbench (``make build-tb_loop run-tb_loop``) measures
41 cycles for every hardware-loop dump.

The engine accepts the next item in cycle 42, so a hardware-loop dump
can be accepted every 42 cycles. With ``rec_ready_i`` high, the other
items are accepted at least every four cycles: an event, a software-loop
record or a hardware-loop measurement every 3 cycles, a loop-init every 4
cycles. ``rec_ready_i`` low holds a finished record in the output register. An
item whose record finds the register full waits for it, and no new item is
accepted meanwhile. The command and the state writes never wait.

Arithmetic units
----------------

The datapath has four arithmetic units: a CORDIC for angles and
magnitudes, a multiply-accumulate unit (MAC), a reciprocal seed unit for
the early-minus-late normalization, and a logarithm unit for the C/N0
report. Each unit is a fixed-latency pipeline that takes one operation
every cycle and has no backpressure, so the issue schedule can place
every operation on an exact cycle. An operation presented with
``in_valid_i`` high in cycle ``n`` leaves with ``out_valid_o`` high in
cycle ``n + N``, where ``N`` is the unit's latency below, and every
operation gives exactly one result. A tag of type ``tag_t`` (a type
parameter, 8 bits by default) travels with the operation unchanged. The
valid bits and tags are reset by ``rst_ni``, so an operation in flight
when ``rst_ni`` is asserted is dropped without a result, and one presented
while ``rst_ni`` is low is ignored. The results are undefined while
``out_valid_o`` is low.

=============  =======  ===============================================
Unit           Latency  Operation
=============  =======  ===============================================
CORDIC         17       angle and magnitude of a 24-bit vector
MAC            4        ``c + round(a * b / 2^s)`` on 64 bits
Reciprocal     3        leading-one position, mantissa and seed of 1/d
Logarithm      6        ``10 log10(v)`` in units of 1/256 dB
=============  =======  ===============================================

All four modules have ``clk_i``, ``rst_ni``, ``in_valid_i``, ``tag_i``,
``out_valid_o`` and ``tag_o``. Their other ports follow each unit. Signed
values are two's complement.

CORDIC
~~~~~~

The CORDIC (``mgb_loop_cordic``) vectors ``(x, y)`` onto the positive x
axis in 16 unrolled iterations, one per pipeline stage after a pre-step.

=====================  ===  =====  ==========================================
Port                   Dir  Bits   Meaning
=====================  ===  =====  ==========================================
``x_i``                in   24     x, signed
``y_i``                in   24     y, signed
``four_quadrant_i``    in   1      1 for atan2 over the whole circle
``angle_o``            out  16     angle, signed, units of 2^-16 cycle
``magnitude_o``        out  27     magnitude with the CORDIC gain, never negative
=====================  ===  =====  ==========================================

Internal values ``x`` and ``y`` are signed 27 bits, and the angle
accumulator ``z`` is 16 bits and wraps modulo 2^16. The operation is:

#. Pre-step. If ``x < 0``, then ``x := -x`` and ``y := -y``, and
   ``z := 0x8000`` when ``four_quadrant_i`` is 1 or ``z := 0`` when it is
   0. If ``x >= 0``, ``z := 0``.
#. Iterations ``i = 0`` to 15, each from the old values of ``x``, ``y``
   and ``z``. If ``y >= 0``: ``x := x + (y >>> i)``,
   ``y := y - (x >>> i)``, ``z := z + A_i``. Otherwise:
   ``x := x - (y >>> i)``, ``y := y + (x >>> i)``, ``z := z - A_i``.
   Here ``>>>`` is an arithmetic shift right, which rounds toward minus
   infinity.
#. ``angle_o = z`` and ``magnitude_o = x``.

The constants are ``A_i = round(2^16 atan(2^-i) / (2 pi))``:

====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====
i     0     1     2     3     4     5     6     7     8     9     10    11    12    13    14    15
====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====
A_i   8192  4836  2555  1297  651   326   163   81    41    20    10    5     3     1     1     0
====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====  ====

With ``four_quadrant_i = 1`` the angle is ``atan2(y, x)`` over the whole
circle (0x8000 stands for half a cycle). With ``four_quadrant_i = 0`` it
is ``atan(y / x)`` folded into the right half plane, which is what the
Costas discriminator needs. The magnitude is about
``1.64676 sqrt(x^2 + y^2)`` and stays below 2^25 for every input, and it
never decreases from one iteration to the next. The input ``(0, 0)``
gives magnitude 0 and the angle ``sum(A_i)`` modulo 2^16 (18182), which
the microprogram must treat as meaningless.

Multiply-accumulate
~~~~~~~~~~~~~~~~~~~

The MAC (``mgb_loop_mac``) multiplies, scales with rounding and adds.

=============  ===  ====  ==================================================
Port           Dir  Bits  Meaning
=============  ===  ====  ==================================================
``a_i``        in   25    multiplicand, signed
``b_i``        in   25    multiplier, signed
``c_i``        in   64    addend, signed
``shift_i``    in   6     right shift ``s`` of the product, 0 to 63
``result_o``   out  64    result, signed
=============  ===  ====  ==================================================

In exact integer arithmetic, with ``P = a * b`` (50 bits, signed):

* ``t = floor((P + 2^(s-1)) / 2^s)`` for ``s > 0``, and ``t = P`` for
  ``s = 0``
* ``result_o = (c + t) mod 2^64``, read as a signed 64-bit number

So a product that ends exactly on a half rounds toward plus infinity
(``a = 3``, ``b = 1``, ``s = 1`` gives ``t = 2``, and ``a = -3`` gives
``t = -1``). For ``s >= 50`` the term ``t`` is always 0. Nothing
saturates.

The product is formed from two partial products in the first stage
(``a`` times the low 13 bits of ``b``, unsigned, and ``a`` times the top
12 bits, signed), summed in the second, shifted in the third and added to
``c`` in the fourth. The rounding bit ``P[s-1]`` enters the final add as
its carry.

Reciprocal seed
~~~~~~~~~~~~~~~

The reciprocal unit (``mgb_loop_recip``) normalizes a positive operand
and looks up a first estimate of its reciprocal, which one Newton step on
the MAC then refines.

================  ===  ====  ====================================================
Port              Dir  Bits  Meaning
================  ===  ====  ====================================================
``operand_i``     in   48    ``d``, unsigned
``zero_o``        out  1     ``d = 0``
``position_o``    out  6     ``p``, position of the leading one of ``d``
``mantissa_o``    out  17    ``m``, unsigned Q1.16, in [2^16, 2^17)
``seed_o``        out  16    ``r0``, unsigned Q1.15, about ``1 / m``
================  ===  ====  ====================================================

For ``d > 0``, ``p = floor(log2 d)`` and ``m = floor(d * 2^16 / 2^p)``,
so ``m`` holds the leading one and the 16 bits below it, with zeros
filled in below bit 0 of ``d`` when ``p < 16``. The mantissa is therefore
``d / 2^p`` truncated to 16 fraction bits. The seed is
``r0 = S[k]`` with ``k = m[15:10]``, the top six fraction bits, and
``S[k] = round(2^15 / (1 + (k + 1/2) / 64))``, the reciprocal at the
middle of the segment:

====  =====  =====  =====  =====  =====  =====  =====  =====
k     +0     +1     +2     +3     +4     +5     +6     +7
====  =====  =====  =====  =====  =====  =====  =====  =====
0     32514  32018  31536  31069  30615  30175  29747  29331
8     28926  28533  28150  27777  27414  27060  26715  26379
16    26052  25732  25420  25116  24818  24528  24245  23967
24    23697  23432  23173  22920  22672  22429  22192  21960
32    21732  21509  21291  21077  20867  20662  20460  20262
40    20068  19878  19692  19508  19329  19152  18979  18809
48    18641  18477  18316  18157  18001  17848  17697  17549
56    17404  17261  17120  16981  16845  16710  16578  16448
====  =====  =====  =====  =====  =====  =====  =====  =====

For ``d = 0`` the unit gives ``zero_o = 1``, ``p = 0``, ``m = 2^16`` and
``r0 = S[0]``. The seed's relative error ``|1 - m r0 / 2^31|`` is at most
0.00776.

The Newton step ``r1 = r0 (2 - m r0)`` takes two MAC operations, and all
its operands fit the MAC's 25 bits:

#. ``e = 2^24 + round(-(m * r0) / 2^8)``, that is ``a = m``,
   ``b = -r0``, ``c = 2^24``, ``s = 8``. The result ``e`` is
   ``2 - m r0`` in Q.23 and lies between 8323703 and 8453632.
#. ``r1 = round(r0 * e / 2^15)``, that is ``a = r0``, ``b = e``,
   ``c = 0``, ``s = 15``. The result is ``1 / m`` in Q.23 and lies
   between 4194272 and 8388104.

Then ``1 / d`` is about ``r1 * 2^-(23 + p)``, so a numerator ``n`` is
divided by ``d`` with one more MAC operation (``a = n``, ``b = r1``) whose
shift includes ``23 + p``. Over every mantissa, ``r1 * m * 2^-39 - 1``
lies between ``-6.01e-5`` and ``+1.7e-7``. The error against ``1 / d``
itself adds at most ``2^-16`` from the truncation of ``m``.

Logarithm
~~~~~~~~~

The logarithm unit (``mgb_loop_log``) turns a power or ratio into
decibels for the C/N0 report.

=============  ===  ====  ===================================================
Port           Dir  Bits  Meaning
=============  ===  ====  ===================================================
``value_i``    in   48    ``v``, unsigned
``zero_o``     out  1     ``v = 0``
``level_o``    out  16    ``L``, about ``10 log10(v)``, units of 1/256 dB
=============  ===  ====  ===================================================

For ``v > 0``, with ``p`` and ``m`` formed from ``v`` exactly as in the
reciprocal unit and ``f = m - 2^16`` (the 16 fraction bits):

* ``k = f[15:10]`` and ``r = f[9:0]``
* ``y = T[k] + floor((D[k] * r + 512) / 1024)``, with
  ``T[k] = round(2^16 log2(1 + k / 64))`` for ``k = 0`` to 64 and
  ``D[k] = T[k+1] - T[k]``
* ``X = p * 2^16 + y``, which is ``log2 v`` in units of 2^-16
* ``L = floor((X * K + 2^25) / 2^26)``, with
  ``K = round(2^10 * 2560 log10 2) = 789132``

For ``v = 0`` the unit gives ``zero_o = 1`` and ``L = 0``. ``y`` never
exceeds 65535, and ``L`` is at most 36991 (for ``v = 2^48 - 1``), so
nothing saturates. The table ``T`` is:

====  =====  =====  =====  =====  =====  =====  =====  =====
k     +0     +1     +2     +3     +4     +5     +6     +7
====  =====  =====  =====  =====  =====  =====  =====  =====
0     0      1466   2909   4331   5732   7112   8473   9814
8     11136  12440  13727  14996  16248  17484  18704  19909
16    21098  22272  23433  24579  25711  26830  27936  29029
24    30109  31178  32234  33279  34312  35334  36346  37346
32    38336  39316  40286  41246  42196  43137  44068  44990
40    45904  46809  47705  48593  49472  50344  51207  52063
48    52911  53751  54584  55410  56229  57040  57845  58643
56    59434  60219  60997  61769  62534  63294  64047  64794
64    65536
====  =====  =====  =====  =====  =====  =====  =====  =====

Against the exact ``2560 log10 v``, ``L`` is never off by more than 0.557
units (0.0022 dB), of which 0.5 is the final rounding. This figure is
found by evaluating every mantissa at every position.

Tables
~~~~~~

The constants ``A_i``, ``S``, ``T`` and ``K``, and the C/N0 envelope
correction ``C``, are generated by
``rtl/loop/gen_loop_tables.py`` into the package ``mgb_loop_tables_pkg``
(``rtl/loop/mgb_loop_tables_pkg.sv``), which is committed with the script
and must be compiled ahead of the units. The script with ``--check``
compares the committed package with a fresh one, and it also prints the
seed, Newton-step and logarithm figures given above.

The self-check bench ``dv/tb_loop_arith`` (``make build-tb_loop_arith
run-tb_loop_arith``) compares every unit bit for bit with an independent
C++ implementation of these rules, on corner and random operands, with
random gaps between operations and with resets in mid-traffic. It checks
each latency and tag, runs every mantissa through the Newton step on two
chained MACs against the bounds above, and measures the worst logarithm
error (test ``log_error_bound``).
