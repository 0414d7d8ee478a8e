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

===============  ===============================================================
Bench            What it checks
===============  ===============================================================
tb_crossing      The sample crossing and the handshake: random clock ratios in
                 both directions, every word read once and in order, drops only
                 when full or not running, the fixed latency, each side reset
                 alone in mid-traffic and an access in the first cycle after.
tb_regs          Every macro of ``sw/include/mgb_regs.h`` against the package
                 constants and against the host unit driven through the
                 header's own offsets. Before the bench, a script compares
                 the header with the register map tables of the interface
                 document: every register address at every index and every
                 field's position and width, and every header address and
                 profile field must be in the tables.
tb_prim          The shared primitives ``mgb_normalize`` (the loop engine's
                 width, the widest value, and narrow widths sent exhaustively)
                 and ``mgb_tag_pipe`` at two latencies.
tb_plant         The testbench's own front-end model, AXI4-Lite BFM and AXI4
                 memory model, before they are trusted at the top level.
model            The reference model alone: carrier table and dither, C/A
                 codes, reloads, BOC, a hand-computed dump, events, and 200
                 random channels against a brute-force sum. For the loop
                 engine: its tables, the CORDIC against ``atan2``, the MAC,
                 reciprocal and logarithm against their stated bounds, the
                 discriminators against double-precision formulas, filter
                 step responses, bit sync on a synthetic bit stream, and
                 hardware loops inside the full model.
tb_loop_arith    The loop engine's arithmetic units bit for bit against an
                 independent C++ implementation, with random gaps and resets
                 in mid-traffic (loop engine document, "Arithmetic units").
tb_loop          ``mgb_loop`` alone against the loop model, with a signal model
                 of one satellite per channel driven by the engine's commands.
tb_corr          ``mgb_correlator`` with ``mgb_codegen`` against the model, with
                 a ring model that refuses reads in ring-write cycles.
tb_corr_reduced  The same suite on the correlator of the layout
                 (``syn/units/mgb_correlator_reduced.sv``, 16 channels and two
                 commit entries), with the model set to the same counts.
tb_fft           The forward and inverse FFT against the acquisition model's
                 vectors, a chained round trip and a reset in mid-frame
                 (acquisition document).
tb_top           ``mgb_top`` with the front-end model, host BFM, memory model,
                 record checker and sample-conservation checker.
===============  ===============================================================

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
cn0_phase            C/N0 at 45 and 38 dB-Hz while the carrier phase follows
                     a sawtooth of 12 degrees peak that steps once per
                     integration and repeats every six, which the loop cannot
                     follow. The mean of 12 windows of 256 updates must lie
                     within 0.8 dB of the signal's C/N0 and every window
                     within 2.9 dB, with code lock held
realign              bit sync for ``N`` of 1, 2, 4, 5, 10 and 20 with the bit
                     edges at a random offset from the first boundary. With
                     ``N > 1`` the channel must search on one-period
                     integrations. After sync every boundary must lie a
                     multiple of ``N`` periods from a bit edge, and 12 bits
                     must come at their edges, every ``20 / N`` dumps, valid
                     and equal to the transmitted ones (or all their
                     complements)
discontinuity        a dump whose period index jumps by five after sync
                     (``Nb = 4``, ``N = 1``, ``H = 2``) must clear sync, the
                     edge, the bit position and count, the data bit and its
                     valid flag. One more sign change then gives no sync,
                     which shows the histogram cleared. Sync is not driven
                     to completion again after the jump
pull_in_edge         four channels on the FLL-assisted pull-in profile at
                     40 dB-Hz with data bits, the second-order PLL from +240
                     and -250 Hz and the third-order from +250 and -240 Hz,
                     each with 0.25 chip of code error of the same sign. A
                     PLL lock with the phase within 0.15 cycle must start
                     within 1,000 (second order) or 2,500 (third order)
                     updates and last 100. After a loop-init to the
                     tracking profile the phase must stay within 0.2 cycle
                     and the mean frequency error within 2 Hz from update
                     100 to 400, with the lock flag set at the end
fll_windows          the FLL window across one invalid dump in five, a
                     window field of 1 (four pairs), and a window lowered
                     while one is open (it ends at the next pair)
bit_profiles         ``N = 3`` with ``Nb = 20`` neither searches nor syncs,
                     and with ``N = 4`` the dump that declares sync with its
                     lock flag clear realigns and the bits complete
search_ramp          third-order PLL, ``N = 20``, 5 Hz/s at 40 dB-Hz: the
                     phase stays within 0.1 cycle through the edge search,
                     and after a quarter-cycle phase step in the search the
                     channel relocks on 20-period integrations and syncs
search_lock          lock groups in the edge search: the flag stays set at
                     40 dB-Hz with tap shift 5 and clears for a carrier 35
                     degrees off, and at 30 and 33 dB-Hz the search is given
                     up at most four times before sync
cn0_windows          C/N0 windows with ``cn0_extend``: ``N = 20`` at tap
                     shift 5 and 50 dB-Hz (mean and spread of 8 windows),
                     ``N = 1`` at 30 dB-Hz, and ``N = 4`` with a long edge
                     search, whose first estimates come from one-period
                     windows; every window within four spreads of its bias
                     in the loop engine specification's tables, and the
                     mean within its bound, a window at 0 counted in both
random_seed1..3      random channels, profiles, visit kinds, gaps and
                     backpressure
===================  =========================================================

Loop arithmetic bench tests
---------------------------

Every result is compared bit for bit with the C++ implementation of the
bench, together with its latency and tag. A CORDIC result of radius 2^16
or more must also lie within its angle and magnitude bounds of ``atan2``
and the radius, every logarithm within 0.557 of 1/256 dB of the exact
value, and every refined reciprocal within a relative error of -6.01e-5
to +1.7e-7. The random tests leave about one cycle in ten idle.

=====================  =======================================================
Test                   Case
=====================  =======================================================
cordic_corner          every pair of 16 corner values (zero, small values,
                       ±16, ±1,000, ±2^22 and the 24-bit extremes) in both
                       quadrant modes, back to back
cordic_random          200,000 random operands of random bit length up to 24,
                       in both quadrant modes
mac_corner             every pair of 14 corner operands (the 25-bit extremes
                       among them) with five addends (the 64-bit extremes
                       among them) and 12 shifts from 0 to 63
mac_random             200,000 random 25-bit operands with random 64-bit
                       addends and shifts
recip_corner           zero and ``2^k``, ``2^(k+1) - 1``, ``2^k + 1`` and
                       ``3 * 2^k`` for ``k`` from 0 to 47
recip_random           100,000 random operands of up to 48 bits
newton_every_mantissa  every 16-bit mantissa once, at a random position from
                       16 to 47 with random lower bits
log_corner             zero and ``2^k``, ``2^(k+1) - 1`` and ``2^k + 1`` for
                       ``k`` from 0 to 47
log_random             200,000 random operands of up to 48 bits
log_error_bound        no RTL. The C++ logarithm rules, at both ends of every
                       mantissa's run at every position, must stay within
                       0.557 of 1/256 dB of the exact value. The RTL is tied
                       to these rules by the bit-exact tests above
reset_in_traffic       50 resets, with operations issued before and during
                       each. No result may come out in reset or for an
                       operation issued before it, and an operation issued in
                       the first cycle after it must come out on time
=====================  =======================================================

Correlator bench tests
----------------------

The bench checks the loop fields of every item that leaves the correlator
(specification, "Loop-init items"). A loop-init item must carry the mode,
profile, ``int_periods`` and rates of its commit. Every dump and measurement
item must carry the mode, profile and ``int_periods`` of the configuration
its channel runs on, the old one for a truncated dump. A measurement item's
rates must equal those in its record. In the tests that run the model, each
dump item's rates must equal the model's rates for that dump: the rates in
force before the commit for a truncated dump, the visit's rates for any
other. Each test's PASS line gives how many dump items' rates were checked
and how many of them were truncated dumps. The hardware-loop tests run
without the model and do not check the rates of dump items. No output of
the top shows the rates of a dump item, because the loop engine reads the
rates only from loop-init items, so only these benches check them.

====================  =========================================================
Test                  Case
====================  =========================================================
one_channel           one channel on back-to-back ready blocks (R1), reprogram
                      and stop
two_channels          two channels on back-to-back blocks with host commands
                      and a memory-code commit (R1)
channels_64           all 64 channels dumping in one block, cycles per block
                      against 5,200
lfsr_lengths          every LFSR length 1 to 32 with reloads (R11)
memory_codes          memory codes, codes that wrap the memory, a rebased commit
boc                   every BOC k with sine phasing, several with cosine
fast_chip             chip rate just below one chip per sample (R11)
epoch_lanes           code epochs on lane 0, between lanes, on sample 511
commit_epoch          new epoch on lane 0, mid-group and sample 511 of the
                      commit block (R3)
commit_order          commits in descending channel order, busy and full
                      refusals, a cancel (R4)
reprogram             a PRN reprogrammed while active, old code up to the
                      target block and the new from it
rate_epoch            rate updates in blocks that hold an epoch, late,
                      next-visit and replaced commands, a command cancelled
                      by a commit (R2)
lost_blocks           lost blocks mid-integration, with a boundary, at sample
                      0 and at a commit
saturation            every tap saturated over a long integration
second_boundary       two boundaries in one visit disable the channel
restart               front-end restart with commits, commands and epochs
                      pending (R6)
continuity            NCO phases over many context restores against the
                      model's continuous accumulation
epoch_late            late measurement epochs catching up
stop                  STOP and resume
commit_late           commits written after their block's visit started (R4)
core_reset            core reset in mid-visit, a commit in the first cycle
                      after it
restart_command_race  six rounds of host commands offered back to back, each
                      as soon as the last response is in, from a few
                      hundred cycles before a front-end restart marker to a
                      few hundred after it. The marker queues behind the
                      last block's visits, reaches an idle engine, follows a
                      lost block or arrives mid-visit. The records are then
                      replayed through the model with the outcomes that the
                      engine reported, and the model must allow each of
                      them. An applied command must show its rates in the
                      measurement of its visit, in order per channel and not
                      before its response, and a command cancelled by the
                      restart must be the channel's newest accepted one. At
                      least one command must be accepted before the restart,
                      one refused after it and 20 offered within 200 cycles
                      of it. Commands to the stopped channels follow each
                      restart, and new commits and commands follow the last
hw_loops              one hardware-loop channel on back-to-back blocks with
                      the model off and a stand-in for the loop engine that
                      answers every dump 48 cycles later, so records are not
                      compared with the model. A mode change of a disabled
                      channel is refused. Each command's rates must hold
                      from the next block, and a realignment must set the
                      integration count of the next block. The change to
                      software loops gives its event and no loop-init and
                      refuses a second change. The change back gives a
                      loop-init with the rates in force, ahead of its event
                      and of the new generation's dumps. A handover with a
                      dump in flight gives a truncated dump, a stale command
                      is reported and not applied, and a front-end restart
                      cancels a pending mode change, with the cancel event
                      ahead of the restart event
hw_loops_64           every channel in hardware loops with random taps,
                      dumping in nearly every block, with the model off and
                      the stand-in loop engine answering in 1 to 48 cycles.
                      Over 16 blocks the worst cycles per block must stay
                      within 5,200, and at least 12 commands for each
                      channel, counted over all channels, must be seen to
                      hold from the block after their dump. The reduced
                      bench runs it with its 16 channels
lfsr_short_reload     eight LFSR signals with reload counts of one to eight
                      steps (1 to 8 for the first register, 8 to 1 for the
                      second, the first 3 to 32 bits long), so a register
                      restarts within the eight steps of one cycle once or
                      several times, on 16 channels started and stopped in
                      two batches
random_seed1..3       random mix of everything above
====================  =========================================================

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
data_bit_interval      the same with 20- and 7-period integrations, counted
                       from consecutive dumps (``cp_data_bit_inside``)
reset_fe_alone         front-end reset alone in mid-traffic, first access.
                       At most the old count's last block is lost, none of
                       the new count, and BLOCKS_LOST grows by the
                       block-lost events
reset_core_alone       core reset alone in mid-traffic, first access
fe_reset_pending       front-end reset with commits, commands and the epoch
                       schedule pending (R6), blocks lost as in
                       reset_fe_alone
fe_reset_merge         two front-end resets under STOP with no channel
                       running, in block ``s + 7`` (``s`` is BLOCK_INDEX at
                       STOP) and in block 3 of the new count, so the second
                       meets the first's restart marker still queued. There
                       must be one restart event, block-lost events for
                       ``s + 5`` to ``s + 7`` and then for 0 to 2 (or 3) of
                       the newest count, in order, BLOCKS_LOST equal to them
                       plus the four abandoned blocks, SLOT_BUSY within two
                       of that, the FE_RESTART interrupt and no FIFO drop.
                       Two resets 3.5 blocks apart with STOP clear then give
                       two restart events, block 3 of the first new count
                       lost and otherwise only blocks 0 and 1, BLOCKS_LOST up
                       by the block-lost events, and no commit entry in use
fe_restart_block0      eight front-end resets alone at 40.96 Msps and
                       480 MHz, each three cycles long in mid-block, with a
                       sample at every edge from the first that may take one.
                       Each loses only the block being filled (one block-lost
                       event, BLOCKS_LOST up by one, FIFO_DROPS unchanged),
                       BLOCK_INDEX reads 0 while block 1 of the new count
                       fills, and three start commits and an epoch written
                       for block 0 apply and measure there
power_up_block0        power-up with the core released three core cycles
                       before the front end and a sample every three core
                       cycles. Three start commits and an epoch written at
                       once for block 0 apply and measure there, with no
                       block lost and no commit refused late
reset_overlap_block0   both resets in mid-traffic, released three core cycles
                       apart with the core first and then with the front end
                       first, each checked as in power_up_block0
fe_reset_owed          two front-end resets under STOP, with six channels
                       running at 2.048 Msps and ``fe_clk_i`` at 10.24 MHz,
                       host commands pending on them, seven start commits far
                       ahead and the epoch schedule on. STOP is set as soon
                       as block ``s`` is done. The first reset comes halfway
                       through ``s + 1`` and the second halfway through block
                       1 of the new count, after block 0 has reached the
                       ring, so both markers are handled, and the second
                       comes while STOP keeps the first restart's events
                       from being written. A command for channel 0 and a
                       start commit of channel 15 for block 1 are written
                       between the resets, and STOP is cleared at the first
                       edge that may take a sample of the newest count. The
                       slow clock leaves the correlator 1,450 core cycles
                       to free a slot before word 0 of that count arrives,
                       against 816 for the lost block and the middle count's
                       ready block by the progress bound and the handling of
                       the first restart. At
                       40.96 MHz it has 365, and block 0 met a busy slot in
                       a first run, which the specification allows. The
                       events must come exactly in this order: channel 15's
                       commit refused late and the block-lost event of
                       ``s + 1``, seven commit cancels, six command
                       cancels, a restart that stops the six channels with
                       the epoch bit set, block 1 lost, a restart that stops
                       none, and the three commits below. BLOCKS_LOST must
                       grow by two, FIFO_DROPS and SLOT_BUSY must not change,
                       CHAN_ERROR must hold the six channels, every channel
                       status must show no enable, commit or command with its
                       generation and loop mode kept, and FE_RESTART and
                       CHANNEL_ERROR must be raised. BLOCK_INDEX reads 0
                       while block 1 of the newest count fills, SAMPLE_INDEX
                       follows that count, and three start commits and an
                       epoch written once both restart events are in memory
                       apply and measure at block 0. Records match the model
fe_reset_owed_hw       the same with channels 2 to 5 in hardware loops and
                       STOP timed so that channel 5 has a code-period
                       boundary in block ``s + 1``. Its invalid dump there
                       must be in memory, so the last visits before the
                       first marker leave a loop-engine command owed. How
                       long the restart waits for it cannot be seen at the
                       ports
fe_reset_merge_three   three front-end resets under STOP with four channels
                       running as in fe_reset_owed, in block ``s + 7``, in
                       block 3 of the next count and in block 2 of the count
                       after, so the three markers merge. A command and a
                       commit written after the first reset and a commit
                       written after the second must be cancelled with the
                       rest. The events must be block-lost events for
                       ``s + 5`` to ``s + 7``, eight commit cancels, four
                       command cancels, one restart that stops the four
                       channels, block-lost events for 0 to 2 of the newest
                       count (STOP is cleared early in block 2), and the
                       four commits that start the channels again at block
                       7. BLOCKS_LOST and
                       SLOT_BUSY grow by 13, the six events and the seven
                       abandoned blocks, BLOCK_INDEX reads 3 while block 4
                       fills, and records match the model
fe_reset_loop_pending  a front-end reset with loop work pending, on the six
                       channels of fe_reset_owed_hw with its host commands,
                       commits and epoch schedule. Channel 5 dumps in block
                       ``b``, and once ``b`` is done its CHAN_STATUS must show
                       a loop command pending. Channel 1 then asks for
                       hardware loops and channel 3 for software loops, and
                       the front end is reset at sample 29 of ``b + 1``, when
                       the last word of ``b`` has reached the core and word 0
                       of ``b + 1`` has not, so no block is lost. The events
                       must be seven commit cancels, the command cancels of
                       channels 0 and 1, the loop-mode cancels of channels 1
                       (detail 1) and 3 (detail 0), and a restart that stops
                       the six channels with the epoch bit set, all with the
                       front-end flag and block 0. The order of the command
                       cancels among channels and that of the loop-mode
                       cancels are not specified, so each run is compared in
                       channel order. Whether channel 5's cleared loop
                       command is reported is not specified either, so a
                       command cancel of channel 5 may come with the others
                       and the model is set to match. Every channel status
                       must then show no enable, commit or command, with its
                       generation and loop mode kept. Three commits and an
                       epoch at block 0 must apply and measure there, and a
                       start of channel 5 in hardware loops at block 4 must
                       give no command cancel. BLOCKS_LOST and FIFO_DROPS
                       must not change, and records match the model
host_commit_pending    four start commits for one block, a reprogram and a
                       stop commit for one block, a late commit under STOP, a
                       cancelled commit and a new start of the stopped
                       channel, at 2.048 Msps. In every core cycle a probe
                       reads each watched channel's status as a CHAN_STATUS
                       read decoded in that cycle would return it. An applied
                       commit must clear commit-pending in the cycle its
                       generation advances, with the enable as committed, a
                       refused or cancelled one must clear it with the
                       generation kept, and the bit must not rise again.
                       Back-to-back CHAN_STATUS reads over AXI4-Lite during
                       two of the commits must see it set and then pending
                       or applied. The late, cancelled and restarted commits
                       give their events
core_reset_traffic     core reset in mid-burst and mid-access (R7)
quiesce_reset          STOP, IDLE, reset and resume (R7)
core_reset_pulse       the pulse keeps its settings over a core reset
ring_full              ring full, drops and sequence gaps
queue_full             record queue full
error_response         AXI4 error response halts a ring
backpressure           random AXI backpressure on every channel
record_latency         64 dumps and 64 measurements in one block, last B
                       against 50 µs (R10)
record_slow_axi        64 channels at 40.96 Msps dump in one block and latch
                       on its first sample and in every block after it for 24
                       blocks, with AW and W ready in 10 % of cycles. In every
                       ring the records offered (SEQUENCE) must equal those in
                       memory plus DROPS, DROPS must equal both the missing
                       sequence numbers and the model's records that never
                       landed, and every record in memory must match the
                       model. QUEUE_DROPS must equal all drops, a drop must
                       raise RECORD_DROP, and at least 64 dumps and 20 epochs
                       of measurements must be offered. Drops are allowed and
                       no latency is checked, and the 64 measurement records
                       of the first epoch are counted and printed but not
                       checked
=====================  =======================================================

Top-level tests with hardware loops
-----------------------------------

These tests run channels in hardware loops, with the model's loop engine
on, so every record is compared bit for bit and the model applies each loop
command where the engine must. Where a channel tracks a satellite, every
measurement after a settling time is checked against the front-end model's
truth: carrier phase within 0.1 cycle (modulo half a cycle, the Costas
ambiguity) and code phase within 0.15 chip. At the end such a channel must
report PLL lock and code lock, and pass the C/N0 status check. Most
tests run at 2.048 Msps with the front-end clock faster than the core
clock, so four blocks make a millisecond. The profiles are computed from
noise bandwidths by the rules of the loop engine specification
("Profiles"), and the same computation is checked against that section's
worked example. ``+loop_trace=C`` prints channel C's tracking errors.

=====================  =======================================================
Test                   Case
=====================  =======================================================
loop_latency_64        64 channels at 40.96 Msps dump on sample 0 of one
                       block. The time from that sample at ``fe_clk_i`` to
                       each channel's command at the correlator must be at
                       most 35 µs, and the next block's measurement must
                       carry the command's rates. Prints ``LOOP_LATENCY_US``.
meas_latency_hw        64 hardware-loop channels latch on a block's first
                       sample and dump in the same block, 1 µs write round
                       trip, 60 % ready: last measurement B response within
                       50 µs (R10). Prints ``MEAS_LATENCY_US``.
pull_in                six satellites from up to 230 Hz and 0.4 chip off,
                       Doppler drift, a receiver clock 0.8 ppm fast, FLL
                       assistance: lock
pull_in_edge           the same from 240 Hz either way, the worst residual of
                       500 Hz acquisition bins, at the edge of the FLL's
                       250 Hz pull-in range: lock
hw_epoch_edge          tracked satellites at zero Doppler hold their code
                       epochs on a block's last sample, its first, and
                       between lanes, with measurement epochs there too;
                       two channels run the third-order PLL
hw_rate_epoch          a 255-chip code with two periods per integration, so
                       each command applies in a block that holds a code
                       epoch, and a measurement epoch in every block
hw_handover            a locked channel handed to another PRN at another
                       Doppler: cleared loop status until its first dump,
                       then lock on the new satellite (R2)
hw_fe_overflow         two crossing overflows during FLL pull-in, invalid
                       dumps through the short path, lock (R5)
hw_data_bit            four and five periods per integration with boundaries
                       one and two periods after the bit edges: lock, bit
                       sync with its realigning command, data bits
hw_mode_switch         software loops by host commands while the Doppler
                       moves, then hardware loops with a dump in flight,
                       starting from the current rates; back with a dump in
                       flight; LOOP_MODE and CMD_ISSUE refusals, HW_LOOP status
bit_sync               at every dump after sync the reported bit position is
                       the edge exactly when the truth has a bit edge there,
                       and the data bits equal the transmitted ones (or all
                       their complements)
loss_of_lock           signal removed: both lock flags clear and C/N0 falls
                       below 35 dB-Hz within 300 ms, the other channel holds
jitter_short           the jitter setup for 0.2 s after settling, lock and
                       bit-exactness only
jitter_low_short       eight satellites at carrier offsets of 0, +3, -3, +12,
                       -12, 0, +3 and -3 Hz, 0.3 s to settle and 1.2 s
                       measured: pooled PLL jitter within 20 % of theory
cn0_short              one channel each at 30, 35, 40, 45 and 50 dB-Hz with 2,
                       10, 5, 4 and 1 periods, static and dynamic Doppler
                       alternating, with the checks of ``make cn0-sweep``
                       (below) and one window asked for
realign_four,          every offset of the first boundary from the bit edges
realign_five           with 4 and 5 periods: a realigning command, no bit
                       edge inside an integration after sync, data bits
lock_recovery          signals gone for 100 and 400 ms: both lock flags drop
                       and come back, tracking and data bits after the return
pull_in_sweep_short    both PLL orders from +250 and -250 Hz with +0.5 and
                       -0.5 chip, against the pull-in bound below
=====================  =======================================================

The C/N0 status check takes a channel's last four C/N0 windows (a window
closes where the reported value changes) and compares their mean with the
C/N0 of the prompt. That is the front-end model's C/N0 for the satellite
less the carrier table's 0.39 dB, the quantization's 0.050 dB, the other
satellites' power added to the noise and the code offset's
``20 log10(1 - |tau|)`` over the measurements inside each window. The
limit is the bound of the loop engine specification ("C/N0 estimate",
"Bound"), with the windows' spreads combined as the root of their summed
squares over the window count. The integration time comes from the
spacing of the channel's last two valid dumps. The check departs from the
bound in two ways. It averages all four windows, so a window that reads 0
is counted, where the bound leaves it out, and fails the check. For a
window of ``W`` updates the spread of its table entry is scaled by the
root of that entry's window length over ``W``, which the specification
does not state. Fewer than four windows fail the check.

Hardware-loop sweeps
--------------------

``make cn0-sweep`` runs ``cn0_sweep_<N>`` (static Doppler) and
``cn0_sweep_<N>d`` (a Doppler ramp of 6 Hz/s, third-order PLL) for
``N`` of 1, 2, 4, 5, 10 and 20 periods, each with five channels at 30, 35,
40, 45 and 50 dB-Hz and data bits, ``cn0_window = 5`` and ``cn0_extend``
set. After 200 ms of settling every window is compared with the prompt's
C/N0 as above, and a case must close the 8 windows asked for. The mean
over its ``K`` windows must meet the bound of the loop engine
specification, and every window that does not read 0 its single-window
range there. The mean counts every window, so a window at 0 fails it,
where the bound leaves such a window out. Every record is compared with
the reference model bit for bit.

``make pull-in-sweep`` runs ``pull_in_sweep_<o><c>`` for the second- and
third-order PLL (``o`` 2 or 3) and a code start of -0.5, 0 and +0.5 chip
(``c`` n, z or p), each with five channels started at -250, -125, 0, +125
and +250 Hz at 40 dB-Hz with data bits, on the pull-in profile. A PLL lock
that lasts 100 ms must start within 1 s (second order) or 2.5 s (third
order). Software then commits the channel to the tracking profile, and the
channel must report PLL lock again within 250 ms, and from 250 ms on hold
it on every measurement, track the truth, report bit sync and decode the
data bits. The loop-init of the switch restarts the lock filter from zero,
so the flag can drop in the first updates after the switch.

Jitter
------

``make jitter`` runs the test ``jitter`` outside CI: eight satellites at
45 dB-Hz without data bits, a 15 Hz second-order PLL and a 1 Hz first-order
DLL with the early and late taps half a chip apart, 2 s to settle and 8 s
measured. Errors against the truth are taken every millisecond from the
measurement records, each channel's mean is removed, and the standard
deviation is compared with thermal-noise theory (Kaplan and Hegarty,
"Understanding GPS: Principles and Applications", 2nd edition, section 5.6):

* PLL: ``sigma^2 = Bn / (C/N0) * (1 + 1 / (2 T C/N0))`` rad², 0.02195 rad
  (1.258°) for ``Bn = 15`` Hz and ``T = 1`` ms
* DLL: ``sigma^2 = Bn D / (2 C/N0) * (1 + 2 / (T C/N0 (2 - D)))`` chip²,
  0.002870 chip for ``Bn = 1`` Hz and ``D = 0.5`` chip

Each figure must lie within 20 % of theory. Its statistical error comes from
the spread of variances over batches of 0.25 s (PLL) and 2 s (DLL), and
must be below 7 %. The test prints both figures, each over 64,000
samples, with their ratio to theory and that error. The 40.96 Msps latency
tests measure a worst command time of 21.89 µs after the epoch sample
(channel 63, ``loop_latency_64``) and a last measurement B response
22.95 µs after it (``meas_latency_hw``), both in ``make test``.

A carrier offset near zero needs runs of its own, because the carrier
phase then stays on one part of the carrier table for many integrations.
``make jitter`` also runs ``jitter_offset_0``, ``jitter_offset_p3``,
``jitter_offset_m3``, ``jitter_offset_p12``, ``jitter_offset_m12``,
``jitter_offset_p8000.3`` and ``jitter_offset_m8000.3``, the same loops
with all eight satellites at a carrier offset of 0, +3, -3, +12, -12,
+8000.3 or -8000.3 Hz. At 2.048 Msps a carrier of 8 kHz advances by a
whole number of quarter cycles per block, so without the block term of the
dither it would meet the same pairs of phase and dither in every block, and
the extra 0.3 Hz moves it slowly across the table. The PLL figure must lie within 20 % of theory at every offset,
with the same limit on its statistical error. The DLL figure is printed but
not checked there. Near zero Doppler the code keeps one alignment with the
sample clock for seconds (a C/A period is exactly 2,048 samples at
2.048 Msps), so the DLL error wanders slowly and 8 s do not bring its
statistical error below 7 %.

Satellites within a few tens of hertz of each other see a C/A
cross-correlation that turns too slowly to average out and falls inside
the PLL's band. With the code phases of the test ``jitter`` it reaches
-24 dB for some pairs, which is not thermal noise. The offset runs
therefore place PRNs 3, 8, 11, 16, 20, 24, 28 and 32 at code phases of
41.3, 755.3, 863.3, 812.3, 55.3, 702.3, 261.3 and 132.3 chips, where every
pair has the cross-correlation of -1 (out of 1023) for lags within two
chips of its offset, and the testbench checks this before it starts.
``jitter_low_short`` is the CI form with the five offsets on the eight
channels. Pooled over them, its figure has a statistical error of about
4 %.

The same runs on the reference model with the front-end model
(``make loop-model SEED=22``) give these ratios to theory, with the
statistical error of each:

=========================  ==============  =====================
Run                        PLL             DLL
=========================  ==============  =====================
``jitter``                 1.117 (1.6 %)   1.193 (3.7 %)
``jitter_offset_0``        1.080 (1.6 %)   0.957 (4.3 %), printed
``_p3``                    1.130 (1.5 %)   1.713 (15.2 %), printed
``_m3``                    1.152 (1.5 %)   1.118 (5.2 %), printed
``_p12``                   1.160 (1.6 %)   1.774 (11.4 %), printed
``_m12``                   1.079 (1.5 %)   2.251 (10.8 %), printed
``_p8000.3``               1.098 (1.5 %)   1.137 (4.5 %), printed
``_m8000.3``               1.082 (1.5 %)   1.001 (3.9 %), printed
=========================  ==============  =====================

With the block term taken out of the dither, the PLL at +8000.3 and
-8000.3 Hz reads 1.320 and 1.776, so these two runs fail without it. On
seed 1 the DLL of ``jitter`` reads 1.189. Seeds 2 and 3 read 1.105 and
1.222 with the previous block term of the dither, the last over its
bound. ``mgb_loop_sweep jitter SEED 0,3,-3,12,-12,0,3,-3 300 1200``, the
run of ``jitter_low_short``, reads 1.093, 1.141, 1.068 and 1.043 on seeds
22, 1, 2 and 3.
The figures of ``make jitter`` on the RTL are in the README's results.

Top-level acquisition tests
---------------------------

Every search is checked bit for bit. The testbench keeps each sample that
the front-end model presented from sample ``512 B`` on, writes those
samples and the search settings to a file, and runs
``dv/acq/acq_expect.py`` on it, which chains the stages of the NumPy model
(``acq_model.py``) with the engine's settings and prints each code's peak
count, overflow flag, noise floor and four peaks. The test compares them
with the result registers and with the result events, and checks the
search-ended event and ACQ_STATUS. Code table entries are C/A codes from
the two LFSRs, which the script generates by the specification's LFSR
rules. A satellite that the test places must also be found within one lag
and one bin of the truth, where the truth lag is the code epoch's point in
the snapshot. Without enabled channels the front end runs at 240 MHz
(a word every 16 core cycles) while the signal stays that of 40.96 Msps.

======================  =======================================================
Test                    Case
======================  =======================================================
acq_search_small        three satellites, four codes (one absent), seven bins
acq_cycles              the standard search (41 bins of 500 Hz, four blocks)
                        at 40.96 Msps, timed from the last snapshot sample to
                        the rise of ``irq_o[1]``, and SEARCH_CYCLES against
                        START to ``irq_o[1]``. CI searches four codes and
                        holds them to four 32nds of 30 ms, ``make acq``
                        searches all 32 against 30 ms
acq_capture_lost        a capture across words dropped by the crossing (core
                        clock stopped) aborts with its event and refuses
                        START, a late ARM is refused with its event, CANCEL
                        ends a capture without one, and a new capture is then
                        searched
acq_capture_busy        at least four blocks lost to busy ring slots (STOP
                        held) inside the capture window. The word stream has
                        no gap, so the capture must complete with
                        SNAPSHOT_VALID and its snapshot index, and its search
                        must match the model on the samples fed
acq_busy                START refused without a snapshot, while a capture is
                        armed, with bins 0 or 65, codes 0 or 33, SEGMENT or a
                        zero rate, and during a search. ARM refused with
                        ``D`` zero and during a search. The search that runs
                        meanwhile must still match
acq_abort               ABORT together with START after the first code. The
                        finished codes keep their results and events, the
                        others are not marked, and the next search runs whole
acq_no_signal           noise alone, no peak at 6 times the floor or above
acq_noise_lags          noise alone on all 32 C/A codes, one snapshot over
                        three bins around zero Doppler. Every code must give
                        a peak, and the lags of the first peaks must pass a
                        chi-square test of uniformity over four lag bins
                        (eight from 64 peaks on) at 0.1 % and hold the count
                        at lags 0 to 3 to a binomial tail of 0.5 %, which
                        allows one of 32 in CI. ``make acq`` runs eight
                        snapshots over 41 bins and also holds each code's
                        own count at lags 0 to 3 to a tail of 0.5 % over all
                        32 codes
acq_doppler_edges       satellites at -10 and +10 kHz and 210 to 230 Hz inside
acq_phase_edges         code epochs on point 0, on point 2,047 and halfway
                        between them, where the peak straddles the wrap. No
                        two reported peaks may be neighbours
acq_detect              seeded trials at 40 dB-Hz, each searching its true
                        code and two others over the standard 41 bins and four
                        blocks. CI runs three trials, ``make acq`` runs 100
                        (R9) in five runs of 20, prints every miss and needs
                        95
acq_throughput          64 channels at 40.96 Msps with every record checked
                        while a capture and a search run, no block lost. CI
                        searches two codes, ``make acq`` searches 32, which
                        keeps the search running for more than 20 ms of
                        signal
acq_index_wide          a capture and search past sample 2^24 (block 32,768),
                        reached with ``fe_clk_i`` at 476 MHz, just below
                        ``clk_i``, the fastest the interface allows. It runs
                        only in ``make acq`` because the run-up takes minutes
acq_fe_restart          a capture armed after a front-end reset, on the
                        restarted sample index
acq_capture_restart     a front-end reset while a capture is armed and while
                        it runs. Each ends with outcome 5, no snapshot, the
                        capture-cancelled event with the front-end flag, the
                        FE_RESTART interrupt and START refused, and a capture
                        after them completes
acq_capture_shifts      a capture at every shift ``k`` from 0 to 7, on random
                        samples at ``D`` = 1 and on a strong tone in noise at
                        a ``D`` that lets ``S / 2^k`` reach the clamp. Every
                        point of each dumped snapshot is compared with the
                        NumPy model, and the tone's samples must give another
                        snapshot at ``k - 1`` and ``k + 1``
acq_capture_stopped     a capture armed under STOP two blocks ahead at ``D`` =
                        1 completes 16 blocks after ``B`` (outcome 1 and
                        SNAPSHOT_VALID) while blocks are lost to busy slots,
                        IDLE follows, and its dump matches the model
acq_capture_slot_busy   eight channels at the 240 MHz front end, within their
                        progress bound, lose no block in eight. A core-clock
                        stall of 200 blocks then leaves a backlog of lost
                        blocks to visit, so later blocks are lost to busy
                        ring slots without STOP. A capture armed after the
                        gap across at least four such blocks completes, its
                        dump matches the model, and SLOT_BUSY stops growing
                        once the correlator has caught up
acq_segment_refused     START with SEGMENT set refused with ``G`` zero, with
                        two codes or none, with code 0 on a memory code of
                        2,047 chips or on an LFSR code, and with ``Q`` at the
                        code length. The engine stays idle and writes no event
acq_segment_accepted    START with SEGMENT set accepted with ``G`` of 1, 2
                        and 63 and with ``Q`` on the last chip. Each search
                        is aborted at once and ends with its search-ended
                        event, and a last search of one segment runs to its
                        end with DONE, a result event and a search-ended event
acq_segment             a 4,092-chip memory code searched by segments with
                        ``G`` of 1, 2, 3 and 63, the truth in the first, a
                        middle and the last segment, on a segment boundary
                        and in windows that wrap the code's end. Every result
                        and event bit-exact against the model's segment
                        search, the top hypothesis within one of the truth
acq_segment_rules       the refused STARTs of a segment search in a row, then
                        an accepted one on the last chip of a 10,230-chip
                        memory code
acq_segment_start_race  a segment START (one segment, one bin) of a 4,092-chip
                        memory code, offered 0 to 4 cycles after a LENGTH
                        write to the code's signal-table entry was taken.
                        With the window at chip 3,950 the write shortens the
                        code to 2,000 chips (a refused length), lengthens it
                        from 2,000 or shortens it to 4,000, and with the
                        window at chip 4,050 it shortens it to 4,000. The START
                        may be refused only if one of the lengths is invalid
                        and taken only if one is valid, and a taken search
                        must match the model's segment search at one length,
                        the valid one where only one is. The same writes
                        just after a START and about 3,000 cycles into its
                        search must leave its answer and its search on the
                        old length. The port takes a START a few cycles
                        after a write at the earliest, so the last two
                        cycles before the START are not reached, and which
                        length an earlier write gives is not checked (either
                        passes)
acq_memory_codes        a standard search over memory and LFSR codes
                        together, one memory code wrapping the code memory's
                        end, bit-exact and every placed signal found
acq_capture_arm_edge    the ARM moved over 38 core cycles around the arrival
                        of word ``64 B``. Each capture is complete with the
                        exact snapshot or refused as late, and the outcome
                        switches once
acq_capture_gap_start   a gap ending just before word ``64 B`` (the capture
                        starts exactly at ``512 B``), a gap over word ``64 B``
                        and a gap inside the snapshot (aborted, with the
                        word in the event)
acq_capture_too_fast    words four core cycles apart, with ``fe_clk_i`` at
                        twice ``clk_i`` (outside the interface's clock range,
                        inside which no steady stream is that fast), and the
                        burst that the crossing releases after a core-clock
                        stall inside the snapshot. Each capture ends with the
                        outcome and event word that the ingest's word stream
                        gives (6 and the first word to meet a full FIFO), and
                        a capture after them is searched
acq_dump_image          two snapshot dumps, the second wrapping a 200-record
                        ring. Every point of the image against the capture
                        formula on the plant's samples, event 17, the ring
                        registers and interrupt bit 3, then a search checked
                        by the NumPy model fed from the dumped image
acq_dump_refused        every refused DUMP, ARM and START of the interface
                        document, a disabled snapshot ring (128 dropped) and
                        a ring of 65 records (64 written, 64 dropped)
acq_dump_load           64 channels with measurements every block while 60
                        dumps run back to back. No record of rings 0 to 2 is
                        dropped, every measurement record lands within 50 µs
                        of its epoch (24.08 µs at worst), at most eight
                        snapshot bursts wait for their responses
acq_dump_error          four channels tracking at 2.048 Msps beside a snapshot
                        (``D`` = 1) dumped into a 200-record ring, with an
                        SLVERR on the slot of record 40. The dump must end
                        with event 17 for 40 records written and 88 not, one
                        event burst and at most eight bursts outstanding,
                        ring 3 halted and disabled, WRITE_INDEX up by 40,
                        SEQUENCE by 128 and DROPS by 87, QUEUE_DROPS
                        unchanged, RING_HALTED and RECORD_DROP set, and the
                        40 records equal to the capture formula. After the
                        ring is restarted (SEQUENCE 0) a whole dump must
                        match. DUMP then START and START then DUMP, the
                        second offered in the cycle after the first was
                        taken, must answer OKAY and SLVERR. The dump then
                        runs whole with no acquisition event, and the search
                        matches the model and leaves ring 3 unwritten. No
                        tracking record is dropped
acq_dump_resets         four channels tracking at 2.048 Msps. A front-end
                        reset of 300 ns, with samples offered through it,
                        comes after at least 16 records of a dump that the
                        memory slows (latency 400 to 480 cycles, AW ready
                        30 %). The dump must run to its end with
                        SNAPSHOT_VALID kept, event 17 for all 128 records and
                        an image equal to the capture formula. The restart
                        loses at most one block of the old count and none of
                        the new, BLOCKS_LOST grows by the block-lost events,
                        and CHAN_ERROR_LO shows the four channels. Then,
                        under STOP with the engine idle and every tracking
                        record matched, a core reset comes in a dump (memory
                        latency 2,000 to 2,400 cycles). The first access
                        after it reads DUMPING, SNAPSHOT_VALID and BUSY
                        clear, ring 3 CTRL and SEQUENCE read zero, no ring-3
                        burst or event follows, DUMP is refused, and a new
                        capture dumps whole
acq_dump_slow_axi       a short snapshot (``D`` = 1) dumped back to back into
                        a 130-record ring while 64 channels at 40.96 Msps
                        dump in one block and latch every fourth block from
                        that block's first sample, for 30 blocks, with AW and
                        W ready in 10 % of cycles. Each dump must give event
                        17 with its written and unwritten records adding to
                        128, WRITE_INDEX up by the written, DROPS by the rest
                        and SEQUENCE by 128, and its written records must be
                        records of the image, in order. Rings 0 to 2 account
                        for every offered record as in record_slow_axi, with
                        the acquisition engine's events in the event ring
                        counted rather than matched. Every epoch up to eight
                        blocks before the end must have its 64 measurement
                        records in memory within 50 µs of its sample at the
                        front-end port, a dump must overlap the writing of
                        the first epoch's records, and at least five epochs
                        and two dumps must run. It prints the first epoch's
                        latency and the worst
acq_handover            three satellites at 45 dB-Hz and an absent PRN at
                        2.048 Msps (``D`` = 1). Software commits one channel
                        per top peak in hardware loops, and each locks within
                        300 ms in frequency, phase and code. The absent PRN
                        must give no peak at 6 times the floor, a limit that
                        noise alone passes in at most 0.83 % of searches
acq_handover_segment    an aided segment search of a 4,092-chip memory code
                        (window 301 chips before the truth, two segments),
                        then the commit from the top hypothesis locks within
                        250 ms
======================  =======================================================

The long runs gave these figures in one run of ``make acq`` (seed 1) on
an earlier design, before the register after the sums-bank read, and
``make acq`` has not been run on the current one. The search time runs
from the last snapshot sample at the front-end port to the rise of
``irq_o[1]``.

==================================  ========================================  ==========  ======================
Figure                              Result                                    Target      Measured by
==================================  ========================================  ==========  ======================
standard search time, 32 codes      10,820,163 core cycles, 22.54 ms          30 ms       ``make acq``
                                    at 480 MHz                                            (acq_cycles)
blocks lost, 64 channels            none in 2,174 blocks, 1,808 of them       none in     ``make acq``
                                    (22.6 ms) during a 32-code search         20 ms       (acq_throughput)
detection at 40 dB-Hz               94 of 100 (missed), every search          95 of 100   ``make acq``
                                    bit-exact                                             (acq_detect)
==================================  ========================================  ==========  ======================

The detection figure misses its target, so ``make acq`` fails. Every one of
the 100 searches matched the NumPy model bit for bit, so the misses belong
to the chain and its search grid rather than to the RTL, as the acquisition
document's loss and detection study expects (96.1 % over 4,000 model
trials). The misses were trials 1, 20, 21, 27, 40 and 78, each with a top
peak 4.7 to 5.6 times the floor at another cell.

Formal proofs
-------------

``make formal`` runs every task of every ``formal/*.sby`` on its own, two
at a time (``FORMAL_JOBS``), longest first, and prints PASS or FAIL for
each task with its result and time. Each proof takes the RTL of its units
at the smallest configuration that keeps their behaviour, and a harness
around it states the rules of the neighbouring units as assumptions.
Properties are one-expression assertions over monitor counters in the
harness. A bounded task states its depth in clock cycles, and a task that
fails, times out or ends undecided fails the target. The same properties
run in Verilator as concurrent SVA from ``dv/sva``, which ``tb_top`` binds
into ``mgb_ingest`` and ``mgb_correlator``.

==============  ============================  ==============================================
Proof           Design under proof            Abstractions and assumptions
==============  ============================  ==============================================
mgb_cdc_fifo    ``mgb_cdc_fifo`` at depth 4   Clocks and raw resets are free. The data is the
                with its synchronizers, and   writer's sequence number modulo 8 since it
                (start) ``mgb_cdc_restart``   started running, and a flag set by any word
                alone                         offered before that since the write reset. The
                                              first word comes at a free time after the write
                                              reset, and when the writer was released after
                                              the reader it is assumed to run by then. The
                                              start task proves that assumption with the
                                              first word at the engine's first sample edge
                                              and a write clock no faster than the read clock
                                              (a read edge between any two write edges).
mgb_ingest      ``mgb_ingest`` with the       Both domains run on one clock, because the
                crossing at depth 4 and the   crossing has its own proof. A stand-in for the
                event queue                   timebase counts accepted samples and may skip up
                                              to 255 indices at each, so a short trace can
                                              fill a block. The ring RAM returns free data,
                                              because ring writes are checked on the word
                                              stream instead. The correlator side is free,
                                              except that it releases only slots it holds.
                                              The watched block is any block that the 16-bit
                                              sample count can reach.
mgb_correlator  ``mgb_correlator`` with two   The context, configuration, command and target
                channels and two commit       RAMs return free data, so the proof holds for
                entries                       any channel state. Every free value comes from
                                              ``mgb_formal_free`` (below). Host requests are
                                              free and hold until taken. Their channel,
                                              operation and target hold too, and the rest,
                                              which the correlator reads only when it takes
                                              the request, is free in every cycle. Blocks
                                              come in index order, from 0 after a restart
                                              marker, with indices below 256, and a ready
                                              block only in its own released slot (the
                                              mgb_ingest proof shows both). The ring answers
                                              one cycle after each read. The datapath's
                                              visit result is free, except that it holds a
                                              dump only for a visit that streams and starts
                                              accumulating, the rule that the datapath
                                              asserts. A code generator model gives 64
                                              groups per load in load order and stores the
                                              context after the last. A loop-engine model
                                              answers each hardware-loop dump that leaves
                                              the item buffer with one command within 48
                                              cycles. For the progress task the ring never
                                              refuses two reads in a row, the code generator
                                              never stalls two cycles in a row, the item
                                              output is held at most four cycles at a time,
                                              and STOP is low.
==============  ============================  ==============================================

================================================  ==============  ============================
Property                                          Proof           SVA (``dv/sva``)
================================================  ==============  ============================
Every word the reader takes is the next one the   mgb_cdc_fifo    none, ``tb_crossing``
writer stored since both last started                             checks it
When the front end was released after the core,   mgb_cdc_fifo    ``word_not_early_a`` for a
no word is offered before the crossing runs, so   (prove,         front-end reset alone;
the reader's first word is word 0 of the count    start)          ``tb_crossing`` checks all
                                                                  cases
A ready block had all 64 of its words written     mgb_ingest      ``ready_complete_a``
into its own slot, and no other word went there
before the correlator took it
Block events are consecutive and start from 0     mgb_ingest      ``event_order_a``,
after a restart marker, so no block is reported                   ``event_restart_a``
twice or passed over
Nothing is written for a block once it has been   mgb_ingest      ``write_unreported_a``
reported, and a block with words in the ring      (reported)
gets its event
A ready block comes in its own slot, which the    mgb_ingest      ``ready_slot_free_a``,
correlator has released, and a slot the                           ``write_free_slot_a``
correlator holds is never written
No channel is visited twice in a block, and       mgb_correlator  ``visit_once_a``,
channels come in ascending order                                  ``visit_order_a``
A channel enabled from the block's start up to    mgb_correlator  ``visit_every_a``,
its turn is visited, and a restart marker has                     ``visit_block_a``
no visits
Each streaming visit of a ready block reads the   mgb_correlator  ``read_owed_a``,
64 words of the block's slot once each, in                        ``read_address_a``
order, and a lost block's visits read nothing
A slot is released once, after the last read of   mgb_correlator  ``release_held_a``
its block
The scheduler is ready for the next block, and    mgb_correlator  ``scheduler_bound_a``,
every visit of a block has completed, within      (progress),     ``block_bound_a``
the progress bound of taking the block            not proved
================================================  ==============  ============================

The progress bound is the visit budget of 80 cycles for every channel and
once more for the scheduler's own steps, plus one loop-engine answer of 48
cycles that the interlock may wait for: (N + 1) × 80 + 48 cycles for N
channels, which is 288 cycles with two channels, 208 with one and 5,248
with 64. The SVA pauses its count while STOP is set. In the proof one
block, picked by the solver when it is taken, is followed until its
completion shows on ``block_index_o``, which checks every block with a
single age counter. The SVA follows every block in flight instead.

Both the ingest and the correlator proofs run at the short block of two
words (16 samples) that the specification describes, so that a few dozen
cycles hold several whole blocks. The correlator's ``progress`` and
``invariants`` tasks run at 16 words, for the store hand-off described
below. In the ingest proof the crossing is
replaced by an ordered one-clock FIFO with free start, full and read
timing, which is what the crossing's own proof shows. In the correlator
proof the datapath is replaced by a delay line of the same length with a
free visit result, and the code generator model gives a block's two groups
a visit. The correlator's own assertions are left out of the visit and
progress tasks, because with them the visit check took about 40 % longer
at 36 cycles. They run in simulation in every test.

The stand-ins take their free values from ``mgb_formal_free``. read_slang
ignores the ``anyseq`` attribute and reads a variable that has it as a
constant X, which the optimizer then folds to fixed values, and an
assumption on such a value can fold away with it. So read_slang reads
``mgb_formal_free`` as a black box, and ``read_verilog -formal`` gives it
an ``$anyseq`` body. Each task names both in its script.

Results of ``make formal`` with two jobs on a shared machine of eight
cores (times are wall clock, and each task's time-out is in its ``.sby``
file):

==============  ============  ================  =======  ===============================
Proof           Task          Engine            Depth    Result
==============  ============  ================  =======  ===============================
mgb_cdc_fifo    prove         abc pdr           none     pass in 141 s
mgb_cdc_fifo    bmc           smtbmc yices      40       pass in 3 s
mgb_cdc_fifo    cover         smtbmc bitwuzla   80       pass in 124 s, a drop at step
                                                         31, three words read after a
                                                         write reset at 44, a word read
                                                         after a second restart at 65
mgb_cdc_fifo    start         abc pdr           none     pass in 10 s
mgb_cdc_fifo    startcover    smtbmc bitwuzla   100      pass in 41 s, the first word
                                                         edge with both sides running at
                                                         step 78
mgb_ingest      reported      smtbmc bitwuzla   21       pass in 268 s: a passed-over
                                                         block and words after its event
mgb_ingest      bmc           smtbmc bitwuzla   21       pass in 53 s: slot ownership,
                                                         event order, ready blocks, one
                                                         event per block
mgb_ingest      cover         smtbmc bitwuzla   21       pass in 17 s, lost block at step
                                                         14, a released slot written
                                                         again at 16, second ready block
                                                         at 18, a ready block from a
                                                         released slot at 20
mgb_correlator  visits        smtbmc bitwuzla   44       pass in 740 s
mgb_correlator  progress      abc pdr           none     time-out at 300 s, the progress
                                                         bound not proved
mgb_correlator  invariants    smtbmc yices      4        pass in 12 s by k-induction,
                                                         the helper invariants of the
                                                         progress harness at 16 words
mgb_correlator  cover         smtbmc bitwuzla   44       pass in 88 s, a ring read at
                                                         step 21, the second channel's
                                                         visit at 29, a block with both
                                                         channels over at 32, a third
                                                         block after two with visits at
                                                         43
==============  ============  ================  =======  ===============================

The whole target took 904 s (``make formal``, two jobs), failing on
``progress``, against the ten minutes aimed at for CI. The machine ran
other work at a load of about 15 on its eight cores, so a task's time can
differ by a factor of two or more from one run to the next. An earlier run
of the same tasks, with the two-word progress tasks, took 552 s.

Each bounded depth covers two whole blocks of its configuration. The
ingest cover takes a lost block at cycle 14, a second ready block at
cycle 18, a slot written again after the correlator released its ready
block at cycle 16, and a ready block from such a slot at cycle 20, so the
21 cycles of ``bmc`` and ``reported`` check every ingest rule on a block
that follows a whole block through the ring and the event queue, and on
the reuse of a ring slot. They do not reach a full event queue. The queue
holds 19 events, and filling it needs 19 block events with none taken.
Each event needs a word, and each word two accepted samples, so that
takes some 40 cycles, about twice the depth. That case rests on the
queue's own assertion, that nothing is appended to a full queue, in
simulation. The correlator cover takes a third block at cycle 43 after
two blocks with visits, so the 44 cycles of ``visits`` check the visit and
ring-read rules across two whole blocks and the hand-over between them.

The progress bound has no finished proof, so ``make formal`` fails on the
``progress`` task. Its unbounded proof (abc pdr, at 16 words a block and
with the helper invariants below) times out at 300 s in ``make formal``.
Runs outside ``make formal``, at two words and before those invariants,
did not finish either: 24 minutes at two channels and at one channel with
one commit entry (where the rule gives 208 cycles), and seven minutes for
the scheduler's bound alone at one channel. A bounded check would have to
run two blocks of the bound, at least 420 cycles even at one channel, and
a bounded check of the progress task at one channel (abc bmc3) already
took more than 5 seconds a cycle at cycle 27. The bound rests on its SVA
in simulation (``tb_top``, below).

The harness holds helper invariants that tie the scheduler, the preload,
the two visit slots, the ring reads, the delay line, the code generator
model and the visit end to each other. Slots are issued, requested,
joined, done and freed in order, and the ring words and code generator
loads in flight match the live visits. A channel is busy exactly while a
slot holds its visit, and a channel being preloaded has no visit or loop
command outstanding. A visit end has at most one dump item, every code
generator store is taken before the next one arrives, and the watched
block stays with the scheduler or in a slot until its completion shows.
The ``invariants`` task proves them alone by k-induction of length 4, at
the 16 words a block of the progress tasks (below). With them, k-induction
of the bound (``smtbmc yices``, run by hand at 16 words) passes its base
case and still fails its step at lengths 4 and 16 within a minute. The
failures start from states that no trace from reset reaches, at length 4 a
block aged 284 cycles while the scheduler is still preloading a visit, and
at length 16 the watched block open at 276 cycles with the loop-engine
model owing a command to a channel whose interlock is already clear. What
is missing is a time bound for each wait of a block (the channel's
previous visit and loop command in ``StWait``, visit-end stores during the
context reads, a free slot and the code generator load in ``StIssue``, the
lifetime of a visit slot and the length of a visit end), tied to the age
counters, and invariants on the loop-engine model and the item buffer.

Two faults of the harness were found on the way. Either can leave a visit
waiting for ever, and only the first is dealt with.

* At two words a block the code generator store of a visit can arrive
  while the visit end still holds the previous visit's store, because the
  next visit's two groups can be joined within the six-stage delay line
  and the four store cycles of the previous one. A cover run by hand
  (``smtbmc yices``, with ``cg_store_valid_q`` meeting a held store that
  is not being taken) reached it at cycle 36. The later store overwrites
  the held one and the earlier visit end takes it. The later visit end
  then waits for the store of the visit after it, and for ever when that
  visit is of its own channel, which cannot start while the slot is held.
  The visit end's assertion that a store is taken before the next one
  arrives runs only in simulation, and simulation runs only the engine's
  64 words. The specification ("Short block") gives the count. The
  ``progress`` and ``invariants`` tasks therefore run at 16 words a block
  (``LONG_BLOCK``), where the ``invariants`` task proves that every store
  is taken before the next one arrives. The other correlator tasks stay at
  two words.

* The item output model holds ready low for at most four cycles at a time
  but not less often, so it may take only one item every five cycles,
  while the visit end emits one every four. The loop engine takes an item
  at least every four cycles (loop engine document, "Issue schedule") and
  the record writer sustains one record every three (interface document,
  "Record writer"), so the specified path keeps up. A cover run by hand on
  the visit end and the item buffer alone, with the harness's item output
  model and back-to-back visits of three items, pushed an item into the
  full buffer at cycle 65. In the full harness a dropped hardware-loop
  dump would leave its channel's interlock set for ever. Whether the full
  harness reaches this case was not run, and the model is unchanged.

The datapath stand-in keeps the rule of the specification ("Integration
and dumps") that a visit dumps only if it streams and starts accumulating.
A commit's visit starts with accumulating clear, so its only dump is the
truncated one. The datapath asserts the rule, and the 28 tests of
``tb_corr`` and of ``tb_corr_reduced`` pass with the assertion on (``make
build-tb_corr run-tb_corr``, and the same for ``tb_corr_reduced``).
Without it the stand-in let a visit end emit a truncated hardware-loop
dump, a loop-init item and a second hardware-loop dump (a cover reached it
at cycle 108), a visit that the 80-cycle budget does not allow for. The
``invariants`` task proves that with the rule a visit end has at most one
dump item.

The ingest properties pause after a front-end restart, until the next core
reset, because block indices then repeat. The event queue folds a restart
marker that arrives while the previous marker is still queued into that
marker. The blocks of the count abandoned between them get no block-lost
event, and the specification now counts them in BLOCKS_LOST (top-level test
``fe_reset_merge``).

In simulation the SVA ran in the ``tb_top`` tests ``conservation_long``
(327 blocks) and ``full_load_64`` (228 blocks, 64 channels) with no
failure (``make run-tb_top TESTS="conservation_long full_load_64"``).

Each property group below was checked against a deliberate fault, applied
to a copy of the tree and run with the task named, on the harnesses and
depths above. These are deliberate test bugs, never part of the design.

=======================================  ==================  ===========  ============================
Fault (one line, in a copy)              Task                Found at     Property that failed
=======================================  ==================  ===========  ============================
``mgb_ingest``: a block is pushed ready  mgb_ingest bmc      step 20      a ready block in its own
without ``fill_good_q``                                                   released slot
``mgb_ingest``: words written without    mgb_ingest          step 20      nothing written once
``fill_good_q``                          reported                         reported
``mgb_ingest_events``: head block        mgb_ingest bmc      step 15      consecutive events
advanced by two
``mgb_corr_join``: ring address one      mgb_correlator      step 20      read address
group ahead                              visits
``mgb_corr_join``: reads for lost        mgb_correlator      step 20      reads owed, read address
blocks                                   visits
=======================================  ==================  ===========  ============================

The visit-order, release and progress properties and the held-slot write
were not shown to fail, because their faults need traces longer than the
bounded tasks reach.

Coverage
--------

``make test`` builds every bench with Verilator line, branch and
cover-property coverage, and ``make coverage`` merges the data of
``rtl/`` that its runs of every bench except ``model`` and ``tb_plant``
left, with ``verilator_coverage``. Each place in the source
counts once, whatever the parameters of the module copies that reach it.
The target fails when that ``make test`` failed (a top-level test of
``dv/tb_top/known_failures.txt`` is not counted, as in ``make test``), on
a bench or top-level test that left no data, below 90 % of lines or of
branches, on a cover point of
``dv/coverage/cover_points.txt`` that no run hit, on a module with logic
that no bench reaches, and on an exclusion of ``dv/coverage/exclusions.txt``
that has no reason or excludes nothing. Missed lines and branches are
listed in ``build/coverage/gaps.txt``.

The exclusions are code that only simulation sees (assertions and their
bookkeeping), empty default arms, three default arms of state registers
whose every encoding has its own arm, and three 32-bit counts that would
saturate only after 2^32 events. Lines inside functions are measured, so
functions are written with one exit (a result variable and one ``return``
at the end). Verilator 5.052 counts no line of a function that returns
from inside an arm, and such a line shows as missed.

On the current design ``make coverage`` gives 99.4 % of lines (5,728 of
5,765) and 97.6 % of branches (2,041 of 2,092) of ``rtl/``, from 98 runs
of 9 benches, with every one of the 25 cover points hit. By unit, lines
are 98.4 % or more and branches 94.7 % or more (the host's branches are
the lowest, 161 of 170). ``acq_capture_restart`` hits
``cp_capture_restart``, and ``data_bit_interval`` hits
``cp_data_bit_inside`` (four of five 20-period and two of 19 seven-period
integrations hold a transition).

Mutants
-------

``dv/mutants/draw.sh`` draws lines with ``shuf`` from each unit's files,
half from control lines, and applies the first operator of a fixed list
that fits. A line that is already in the table is not drawn again, so a
later draw with the same seed does not repeat an earlier one. The table
``dv/mutants/mutants.tsv`` gives each row's old text, new text and the
test that must catch it, and ``make mutants`` first runs every named test on the unchanged design and
stops if one fails, so that a broken test never counts as a kill, and then
runs the rows on copies of the tree. The tracking path holds 21 of the 31 rows, the loop engine five
(rows 23, 25 and 34 to 36, all killed by ``tb_loop``; rows 21, 22 and 24
left when the C/N0 change removed their lines, and 33 to 35 were drawn in
their place; row 33 left when the C/N0 window was rewritten on deviations
and its line was gone, and row 36 was drawn in its place from
``mgb_loop_power.sv``; row 34 survived ``tb_loop`` at first, because the
extra CORDIC issues are never read, and it is now caught by an assertion
of the loop schedule that only the four vectoring steps issue to the
CORDIC) and the acquisition engine five
(rows 27 and 29 to 32). Row 5 left the table when the find-first-set
function moved into the package and its line was gone, and row 26 was
drawn for the correlator in its place. Row 26, the reset value of a flop
that is written before its only read, survived and is waived. Two rows
first survived with the test drawn for their unit, a slot release on a
dropped word (row 12) and the epoch compare of the timebase (row 15), and
now name the tests that kill them. Row 13 names line 208 of the timebase, where its statement moved when the hold-off of the sample count was added above it, because its text is no longer unique in the file. Row 10 is waived: it fell on the
bookkeeping of an assertion, which is not part of the synthesized design.
The draw now skips assertion sections.

The acquisition rows were drawn from every file of the engine except the
generated FFT table package. Row 28 fell on a parameter check of the FFT
delay line, and its mutant makes the check stop elaboration with ``$error``
in every configuration that it used to accept. Slang refuses it in the lint
step (``make lint``), but ``tb_fft`` built it with the error as a warning,
ran all 36 cases and passed. The bench now stops on such an error, so the
row does not build and left the table, and row 32 was drawn in its place.
Row 30, the segment-count term of the segment START check, survived
``acq_busy``, which tries SEGMENT only with two codes, and is killed by
``acq_segment_refused``. Rows 27, 29 and 31 are killed by the tests drawn
for them. Row 32 clears the flag that marks a word seen since the last front-end
restart, so every word looks like the next one and no gap is found. It
survived ``acq_capture_lost``, whose dropped words reach the capture in a
burst and end it as too fast rather than on a gap, and is killed by
``acq_capture_gap_start``, where a gap over word ``64 B`` must abort on
the gap and not refuse the capture as late.

Row 37 was not drawn. It drops the carrier rate from the loop fields of a
truncated dump, and the comparison of dump items' rates with the model in
``tb_corr_reduced`` kills it.
