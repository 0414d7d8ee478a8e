Test plan
=========

Verification rests on one transaction-level reference model, written from
the specification without reading the RTL. It is C++ behind DPI-C
(``dv/model``), bit-exact for the correlator, the code generator and the
loop engine, and every record that the design writes is compared with it.
Only the hardest parts have benches of their own: the clock crossing, the
correlator with the code generator, and the loop engine. Everything else is
checked at the top level.

All benches run in Verilator with assertions on, random initial state
(``+verilator+rand+reset+2``) and a fixed seed, and each ends with a line
``N passed, M failed``. ``make test`` runs them all.

Benches
-------

=============  ===============================================================
Bench          What it checks
=============  ===============================================================
tb_crossing    The sample crossing and the handshake: random clock ratios in
               both directions, every word read once and in order, drops only
               when full or not running, the fixed latency, each side reset
               alone in mid-traffic and an access in the first cycle after.
tb_regs        Every macro of ``sw/include/mgb_regs.h`` against the package
               constants and against the host unit driven through the
               header's own offsets.
tb_plant       The testbench's own front-end model, AXI4-Lite BFM and AXI4
               memory model, before they are trusted at the top level.
model          The reference model alone: sine table, C/A codes, reloads,
               BOC, a hand-computed dump, events, and 200 random channels
               against a brute-force sum. For the loop engine: its tables,
               the CORDIC against ``atan2``, the MAC, reciprocal and
               logarithm against their stated bounds, the discriminators
               against double-precision formulas, filter step responses, bit
               sync on a synthetic bit stream, and hardware loops inside the
               full model.
tb_loop        ``mgb_loop`` alone against the loop model, with a signal model
               of one satellite per channel driven by the engine's commands.
tb_corr        ``mgb_correlator`` with ``mgb_codegen`` against the model, with
               a ring model that refuses reads in ring-write cycles.
tb_top         ``mgb_top`` with the front-end model, host BFM, memory model,
               record checker and sample-conservation checker.
=============  ===============================================================

Loop engine bench tests
-----------------------

Every test compares each record with the model in order, and each command
with the model's for its channel. Every hardware-loop dump must give its
command exactly 41 cycles after its accept (the issue schedule) and never
after 48, and a software-loop dump none. After every accept the next item
must be taken within the specification's spacing while ``rec_ready_i`` is
high: 42 cycles after a hardware-loop dump, 4 after a loop-init, 3 after
any other item. ``idle_o`` must be low while a record or command is owed and
in the cycle after an accept, high within 200 cycles of the last output,
and never high with an output valid. No port may be active in reset, and
``rec_o`` must hold while it waits for ``rec_ready_i``. Taps come from a
signal model with phase, frequency and code errors and noise at 45 dB-Hz,
unless a test says random. A channel's next visit is sent only after its
command, as the correlator's interlock does.

===================  =========================================================
Test                 Case
===================  =========================================================
init_dump            one channel under each of the eight profiles, from a
                     loop-init; the profile computation against the loop
                     engine specification's example words
flags                valid, invalid, saturated and truncated dumps (commits)
                     on hardware- and software-loop channels, each followed
                     by a valid dump (R5)
records              measurement and event records mixed with dumps, hardware
                     and software loops, measurements alone
profiles             eight channels with their own profiles, then random
                     profile words and random taps
back_to_back         16 channels dumping back to back at the fastest rate,
                     then dumps mixed with measurements and events
hazards              the same channel in consecutive items: loop-init then
                     dump, dump then measurement, truncated dump then
                     loop-init, two loop-inits
backpressure         random ``rec_ready_i`` low 30 % and 70 % of cycles
random_taps          random and full-scale tap values
reset_mid            reset in mid-traffic six times, an item waiting in reset
                     and taken in the first cycle after it
closed_loop          pull-in from 200 Hz and 0.3 chip with the pull-in
                     profile; after 1,000 dumps the phase stays within 0.06
                     cycle, the code within 0.06 chip, the mean frequency
                     error below 1 Hz, and the engine reports PLL and code lock
                     and bit sync. From dump 1,500 every seventh dump is
                     invalid and every dump is followed by a measurement, so
                     short paths meet every bit position
overflow_pullin      the same from -200 Hz and -0.3 chip with two invalid
                     dumps during pull-in (R5)
handover             a locked channel committed to another Doppler and code
                     phase, which must lock again (R2)
mode_switch          software loops, then a switch to hardware loops from
                     the channel's current rates, which must lock, then a
                     switch back with a dump in flight
sync_first_term      bit sync declared where the declaring dump's prompt
                     outweighs the rest of its bit with the other sign, so
                     the first data bit shows it as the first term of the
                     sum, for ``N = 1`` with ``Nb = 4`` and for ``N = Nb = 2``
bad_before_sync      short paths during the histogram count leave the first
                     bit valid, and a short path after sync makes its own
                     bit invalid
fll_normalize        cross and dot products equal to ``-2^n``, where the
                     one's complement keeps one more bit of the vector than
                     the absolute value would
profile_writes       single-word writes to profiles that no channel uses,
                     during traffic, then two channels moved to other
                     profiles by loop-inits
random_seed1..3      random channels, profiles, visit kinds, gaps and
                     backpressure
===================  =========================================================

Correlator bench tests
----------------------

===================  =========================================================
Test                 Case
===================  =========================================================
one_channel          one channel on back-to-back ready blocks (R1), reprogram
                     and stop
two_channels         two channels on back-to-back blocks with host commands
                     and a memory-code commit (R1)
channels_64          all 64 channels dumping in one block, cycles per block
                     against 5,200
lfsr_lengths         every LFSR length 1 to 32 with reloads (R11)
memory_codes         memory codes, codes that wrap the memory, a rebased commit
boc                  every BOC k with sine phasing, several with cosine
fast_chip            chip rate just below one chip per sample (R11)
epoch_lanes          code epochs on lane 0, between lanes, on sample 511
commit_epoch         new epoch on lane 0, mid-group and sample 511 of the
                     commit block (R3)
commit_order         commits in descending channel order, busy and full
                     refusals, a cancel (R4)
reprogram            a PRN reprogrammed while active, old code up to the
                     target block and the new from it
rate_epoch           rate updates in blocks that hold an epoch, late,
                     next-visit and replaced commands, a command cancelled
                     by a commit (R2)
lost_blocks          lost blocks mid-integration, with a boundary, at sample
                     0 and at a commit
saturation           every tap saturated over a long integration
second_boundary      two boundaries in one visit disable the channel
restart              front-end restart with commits, commands and epochs
                     pending (R6)
continuity           NCO phases over many context restores against the
                     model's continuous accumulation
epoch_late           late measurement epochs catching up
stop                 STOP and resume
commit_late          commits written after their block's visit started (R4)
core_reset           core reset in mid-visit, a commit in the first cycle
                     after it
random_seed1..3      random mix of everything above
===================  =========================================================

Top-level tests
---------------

=====================  =======================================================
Test                   Case
=====================  =======================================================
registers              every access rule of the interface document
track_sw_loops         four or more satellites tracked with PLL and DLL
                       closed in host software, every record bit-exact
conservation_long      sample conservation over a long run, phases after
                       restores
latch_one_index        all channels latch at one sample index
full_load_64           64 channels at 40.96 Msps, cycles per block, no loss
codes                  memory codes, BOC, LFSR widths and reloads, top chip
                       rate
time_mark_pulse        time-mark capture and pulse on exact samples
corner_epoch_edge      code epoch on a block's last sample and between lanes
corner_rate_epoch      rate update in an epoch's block
corner_prn_reprogram   PRN reprogrammed while active
corner_fe_overflow     front-end overflow mid-integration, with the core clock
                       stopped for two words (nothing lost) and for longer
                       stalls, which lose exactly the blocks that hold
                       dropped words. One block of slack is allowed only
                       where a synchronizer race meets a block edge, and the
                       next block must be processed whole
corner_ring_overflow   ring overflow under STOP, which loses exactly the four
                       blocks that meet busy slots, and the next block whole
host_next_visit        next-visit, late, on-target and replaced host commands,
                       each applied in a block the ordering rules allow
host_command_race      host commands racing a commit of the same channel,
                       cancelled before its visit, applied or stale after it
corner_data_bit        data-bit transition inside a coherent interval
reset_fe_alone         front-end reset alone in mid-traffic, first access
reset_core_alone       core reset alone in mid-traffic, first access
fe_reset_pending       front-end reset with commits, commands and the epoch
                       schedule pending (R6)
core_reset_traffic     core reset in mid-burst and mid-access (R7)
quiesce_reset          STOP, IDLE, reset and resume (R7)
core_reset_pulse       the pulse keeps its settings over a core reset
ring_full              ring full, drops and sequence gaps
queue_full             record queue full
error_response         AXI4 error response halts a ring
backpressure           random AXI backpressure on every channel
record_latency         64 dumps and 64 measurements in one block, last B
                       against 50 µs (R10)
=====================  =======================================================

Planned for the units still to come
-----------------------------------

These cases wait for the loop engine and the acquisition engine, and are
listed so that they are not lost.

* Loop engine at the top level: a channel that follows the satellite in
  software-loop mode by host commands for a while and then switches to
  hardware loops, which must continue from its current rates and not from
  its last commit (S3); a switch with a dump in flight; handover (R2) and
  overflow during FLL pull-in (R5) through the correlator. The unit bench
  covers the loop engine's side of each.
* Acquisition engine: a capture across a lost word, which must abort and
  refuse searches rather than join the two sides of the gap; the 100-trial
  detection run (R9); the FFT bench at full load (R12).

Mutants
-------

``dv/mutants/draw.sh`` draws lines with ``shuf`` from each unit's files,
half from control lines, and applies the first operator of a fixed list
that fits. The table ``dv/mutants/mutants.tsv`` gives each row's old text,
new text and the test that must catch it, and ``make mutants`` runs them
on copies of the tree. The tracking path holds 20 of the 30 rows; the loop
engine and the acquisition engine will add five each. Two rows first
survived with the test drawn for their unit, a slot release on a dropped
word (row 12) and the epoch compare of the timebase (row 15), and now name
the tests that kill them. Row 10 is waived: it fell on the bookkeeping of
an assertion, which is not part of the synthesized design. The draw now
skips assertion sections.
