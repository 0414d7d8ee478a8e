Test plan
=========

Verification rests on one transaction-level reference model, written from
the specification without reading the RTL. It is C++ behind DPI-C
(``dv/model``), bit-exact for the correlator and the code generator, and
every record that the design writes is compared with it. Only the hardest
parts have benches of their own: the clock crossing and the correlator with
the code generator. Everything else is checked at the top level.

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
               against a brute-force sum.
tb_corr        ``mgb_correlator`` with ``mgb_codegen`` against the model, with
               a ring model that refuses reads in ring-write cycles.
tb_top         ``mgb_top`` with the front-end model, host BFM, memory model,
               record checker and sample-conservation checker.
=============  ===============================================================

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
corner_fe_overflow     front-end overflow mid-integration
corner_ring_overflow   ring overflow with the correlator behind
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

* Loop engine: every item type and profile against the model with the
  48-cycle bound (R8); handover of a locked hardware-loop channel (R2);
  overflow during FLL pull-in (R5); a channel that follows the satellite in
  software-loop mode by host commands for a while and then switches to
  hardware loops, which must continue from its current rates and not from
  its last commit; a switch with a dump in flight.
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
