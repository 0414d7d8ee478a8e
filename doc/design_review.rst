Design review
=============

The plan of the engine was reviewed before design work by reviewers who
had only the requirements and the plan, and again later from the
requirements alone. Each finding below is a concrete case that broke the
plan, the fix now in the design, and the test or run that covers it. The
status column says what that test shows on the current design.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run, and status
   * - R1
     - With one channel and two ready blocks, the context for the second
       block is preloaded before the first block's store, so 512 samples
       of phase repeat. With two channels, a loop command is read before
       the loop engine writes it. A memory-code prefetch before a commit
       reads the old code.
     - high
     - A preload of a channel with a store, loop command or commit
       outstanding waits for it. Commands and commits are read after the
       interlock clears and before the rate multiples and prefetch
       addresses. The consuming read clears a pending flag and a write in
       the same cycle wins.
     - ``tb_corr`` tests ``one_channel`` (one channel on back-to-back
       blocks) and ``two_channels`` (two channels on back-to-back blocks
       with host commands and a commit on a memory-code channel),
       bit-exact against the model, pass. With hardware loops:
       ``tb_corr`` tests ``hw_loops`` (interlock, one and two channels)
       and ``hw_loops_64``, and ``tb_loop`` test ``hazards`` (the same
       channel in consecutive items), pass.
   * - R2
     - A commit hands a hardware-loop channel to another PRN and Doppler,
       but the old pending command and the old loop state stay in force.
     - high
     - A commit carries code state, rates, carrier phase, loop profile and
       mode. At its visit the pending command is discarded, the generation
       advances and a loop-init item resets the loop state. Stale commands
       are dropped.
     - Command discard and generation: ``tb_corr`` test ``rate_epoch``
       (a waiting command cancelled by a commit), passes. Handover of a
       locked hardware-loop channel to another PRN and Doppler: top-level
       test ``hw_handover`` and ``tb_loop`` test ``handover``, pass.
       Switching between software and hardware loops with a dump in
       flight: top-level test ``hw_mode_switch`` and ``tb_loop`` test
       ``mode_switch``.
   * - R3
     - A commit in a block that holds the new code's epoch gives a
       truncated dump and a boundary dump in one visit, and the channel is
       disabled.
     - high
     - Nothing accumulates after a commit until the new code's first
       boundary, and the truncated dump does not count toward the
       one-boundary rule.
     - ``tb_corr`` test ``commit_epoch`` with the new epoch on lane 0,
       mid-group and the last sample of the commit block, passes.
   * - R4
     - Two commits for one block in descending channel order; an in-order
       queue applies the second one block late with state computed for
       the first.
     - medium
     - Eight flop entries matched by channel. A commit whose block has
       passed is refused and reported.
     - ``tb_corr`` tests ``commit_order`` and ``commit_late``. The first
       run of ``commit_order`` found that a refused ninth commit overwrote
       a pending entry, which is fixed. Both pass.
   * - R5
     - An invalid dump during FLL pull-in leaves the FLL reference one dump
       stale, and the next cross-dot spans two intervals.
     - medium
     - The short path marks the stored prompt invalid, and the next valid
       dump makes a PLL-only update. Per-dump counters follow the period
       index in the dump.
     - Top-level test ``hw_fe_overflow`` (front-end overflow during FLL
       pull-in, which must lock, bit-exact) and ``tb_loop`` tests
       ``flags`` and ``overflow_pullin``, pass.
   * - R6
     - After a front-end reset, commits, commands, the epoch schedule and
       a capture stay pinned to old indices and wait for about an hour.
     - high
     - The front-end restart passes through the block stream as a marker.
       It cancels and reports pending commits, host commands and the epoch
       schedule, and stops every channel with a flag.
     - ``tb_corr`` tests ``restart`` and ``restart_command_race``;
       top-level test ``fe_reset_pending``. All pass. The armed capture
       waits for the acquisition engine.
   * - R7
     - A core reset in mid-burst leaves the interconnect waiting for WLAST,
       and a late B response advances a ring over a record not in memory.
     - medium
     - Both AXI interfaces reset with ``rst_ni``, and the interconnect
       ports share that reset. A stop bit and an idle status let software
       quiesce first.
     - Top-level tests ``core_reset_traffic`` and ``quiesce_reset``;
       ``tb_corr`` test ``core_reset``. All pass.
   * - R8
     - An iterative CORDIC gives five operations of 17 cycles per dump,
       far past 48 cycles.
     - high
     - Unrolled CORDIC with one issue per cycle, and early-minus-late
       normalization by a reciprocal seed and one Newton step.
     - ``tb_loop`` asserts at most 48 cycles from every dump's accept
       to its command, for every profile and item kind; every command
       comes 41 cycles after its dump. Passes.
   * - R9
     - A 97 % true detection rate fails a fixed 100-trial test about one
       time in 12.
     - high
     - Replica matched to the boxcar decimator and fixed-point loss under
       0.3 dB, confirmed by a NumPy model before RTL.
     - ``make acq-model``: fixed-point loss 0.073 dB (standard error
       0.005 dB) against floating point. The same run finds the correct
       cell and bin in 965 of 1,000 trials at 40 dB-Hz, against the 98.6 %
       the budget assumed; floating point gives 96.8 %, so the shortfall
       comes from the search grid and data-bit changes, not from the
       fixed point. ``make acq`` at the top level: 94 of 100 trials, every
       search bit-exact against the model, so the target is missed. A
       second attempt, ranking values that add part of the neighbouring
       lag (``make acq-peaks``, 4,000 trials), reaches at best 97.1 %
       against 96.1 % for the cell alone and was not adopted (see the
       acquisition document). Listed in the README's known issues.
   * - R10
     - 128 records in one block with two bursts outstanding and a 1 µs
       round trip land at 78 µs.
     - medium
     - 16 outstanding bursts on one ID with in-order responses and a 1 µs
       round trip enforced by the memory model.
     - Top-level test ``record_latency``: the last measurement record
       lands 22.55 µs after an epoch on its block's first sample, passes.
   * - R11
     - A variable 1 to 8 LFSR steps per cycle puts a long chain and a wide
       select into one feedback cycle.
     - medium
     - Each LFSR steps a fixed eight times per cycle into a chip window,
       and the code NCO takes 0 to 8 chips from it.
     - ``tb_corr`` tests ``lfsr_lengths`` and ``fast_chip``, and the
       top-level test ``codes``, all pass. The first ``make synth`` found
       the eight chained steps 1.1 ns too slow, so the loop now uses the
       leap-forward fallback (eight feedback masks formed per visit).
   * - R12
     - The FFT delay lines were counted for one FFT, and the 1,024-point
       line did not fit its macro.
     - medium
     - Both sets of delay lines are listed, with four points a word for
       the longest line and per-stage scaling in the inverse FFT.
     - ``tb_fft``: both FFTs bit-exact against the NumPy model with
       frames back to back at full rate, passes. ``make synth`` counts
       six delay-line macros for the two FFTs.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run, and status
   * - S1
     - A front-end reset falls just before a core clock edge while the core
       writes a word to the ring. If the read side of the crossing were
       reset asynchronously by it, the ring write enable and address would
       change inside their setup window. In the other direction a core
       reset could tear the pulse settings while the front-end side copies
       them.
     - high
     - Each side of each crossing is reset only by its own domain's reset.
       The other side's reset arrives as a synchronized request that
       clears it synchronously. Handshake data registers are not reset.
     - ``tb_crossing`` (each side reset alone in mid-traffic) and the
       ``mgb_cdc_fifo`` proof of ``make formal``; top-level tests
       ``reset_fe_alone``, ``reset_core_alone`` and ``core_reset_pulse``.
       All pass.
   * - S2
     - A commit that reprograms a running channel to another PRN does not
       carry the configuration word, so the PRN's initial states change
       either before or after the target block and one of the two codes
       is wrong.
     - high
     - The commit carries the whole configuration word, which is written
       at the target visit before any code reload or prefetch uses it.
     - ``tb_corr`` test ``reprogram`` and top-level test
       ``corner_prn_reprogram``, both pass.
   * - S3
     - A channel committed in software-loop mode follows the satellite by
       host commands, then switches to hardware loops and restarts its
       filters from the rates of the old commit.
     - high
     - A change to hardware loops sends a loop-init item with the
       channel's current rates at its next visit, ahead of any dump of
       that visit.
     - Top-level test ``hw_mode_switch`` and ``tb_corr`` test
       ``hw_loops`` (the loop-init carries the current rates).
   * - S4
     - A word dropped during snapshot capture shifts the last part of the
       snapshot, and the search reports a wrong code phase as a normal
       peak.
     - high
     - The capture checks word-index continuity. On a gap it aborts, marks
       the snapshot invalid, reports the error and refuses searches on it.
     - Top-level test ``acq_capture_lost`` (a capture across a lost
       block aborts, reports and refuses searches).

Review of the tracking path as built
------------------------------------

The tracking path was read again as a whole once it ran, together with its
tests, mutant table and constraints, before the loop and acquisition
engines were added.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run, and status
   * - T1
     - The record writer took a record in any cycle with no ready, and its
       four-record input buffer matched the correlator's spacing exactly.
       A second producer would overrun it with only an assertion to
       notice.
     - high
     - The writer has an input ready, every producer comes through a
       round-robin arbiter, and the queue-full drop stays the only loss.
       The correlator buffers its own items (four entries, derived in the
       specification) and asserts that none meets a full buffer.
     - Top-level test ``record_slow_axi`` (64 channels dumping and
       latching with AXI ready at 10 %, every record in memory or
       counted), ``record_latency``, and the arbiter's assertions, pass.
       The acquisition engine is the second producer at the top, but no
       test drives it at a high record rate.
   * - T2
     - Only the crossing had a proof. Sample conservation and the
       scheduler's progress bound had none.
     - medium
     - SymbiYosys harnesses for the ingest and the correlator at two
       channels with RAM contents abstracted, and the same properties as
       concurrent SVA bound into the top-level bench.
     - ``make formal``: the crossing proof passes in about 1.5 minutes.
       Ingest and correlator pass bounded checks of 40 cycles and their
       covers, but their unbounded proofs (progress included) time out at
       45 minutes, so ``make formal`` fails. The SVA pass in
       ``conservation_long`` and ``full_load_64``.
   * - T3
     - The overflow tests accepted any loss from one block before to
       eight after the disturbance and took the lost set from the
       engine's own events.
     - medium
     - The expected lost blocks are derived from the words offered while
       the core could not take them, with one block of synchronizer race
       allowed at each edge.
     - Top-level tests ``corner_fe_overflow`` and
       ``corner_ring_overflow``, pass.
   * - T4
     - Next-visit and stale host commands were exercised only in the
       correlator bench.
     - low
     - Top-level tests for both, with a stale command racing a commit.
     - Top-level tests ``host_next_visit`` and ``host_command_race``,
       pass. They found that CHAN_STATUS dropped its command-pending bit
       for a few cycles while a visit examined a command that was not
       due, which is fixed.
   * - T5
     - The top level had no assertions on its bus ports.
     - low
     - AXI4-Lite and AXI4 protocol assertions at the end of ``mgb_top``,
       and BREADY now held low in reset like the other ready and valid
       outputs.
     - Every top-level test runs with them.
   * - T6
     - Files past the 600-line guide, a duplicated function, per-channel
       command targets in flops read through a wide mux.
     - low
     - The code generator, scheduler, datapath, dump unit and loop
       datapath were split, the find-first-set function lives in the
       package, and the command targets sit in a register file read at
       preload.
     - ``tb_corr`` and ``tb_loop`` give the same cycle and record counts
       before and after.


Closure of the loop engine, acquisition and host
------------------------------------------------

These faults were found by the top-level tests, by reading, or by the
verifiers' models while the loop engine, the acquisition ranking and the
host registers were brought to their targets.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run, and status
   * - C1
     - Satellites at 45 dB-Hz and 10 Hz Doppler read 37 to 41 dB-Hz. The
       estimate used the in-phase amplitude ``|iP|``, so the residual
       phase counted as noise. The carrier table of the time (16 entries
       indexed by ``PHI[31:28]``) stepped that phase at low Doppler, and
       15 degrees rms cost 2.9 dB at 45 dB-Hz.
     - high
     - The window sums the prompt's CORDIC envelope and takes out the
       noise along the signal, with a window-bias table and a low-ratio
       correction table. Only full-length continuous updates enter.
     - ``tb_loop`` ``cn0_phase`` (12 degree phase sawtooth), top-level
       ``hw_epoch_edge`` and ``hw_data_bit``, pass. ``make cn0-study``
       gives the accuracy table. Top-level ``cn0_short`` fails its bias
       bound (README known issues).
   * - C2
     - The envelope estimate of noise alone read about 31 dB-Hz at 1 ms,
       so code lock never cleared.
     - high
     - Low-ratio correction table in the C/N0 arithmetic.
     - Top-level ``loss_of_lock`` and ``lock_recovery``, pass.
   * - C3
     - A channel with 4- or 5-period integrations that start off the bit
       edge was never realigned. With ``N`` dividing ``Nb`` the histogram
       saw only boundary positions, so ``int_count`` equalled ``N``.
     - high
     - After PLL lock a channel with ``N > 1`` searches the bit edge on
       one-period integrations, and the declaring dump moves the
       boundary onto the edge. Continuity follows the length that each
       command sets.
     - ``tb_loop`` ``realign`` (every length from random offsets) and
       ``discontinuity``; top-level ``realign_four``, ``realign_five``
       and ``hw_data_bit``, pass.
   * - C4
     - From 240 Hz with data bits, each bit change kicked the whole-cycle
       FLL by half a cycle, and the third-order profile slipped.
     - high
     - Windowed FLL (cross and dot summed over ``2^fll_window`` pairs,
       one whole-cycle angle per window) and a gate that drops the FLL
       term in PLL lock.
     - ``tb_loop`` ``pull_in_edge`` passes. ``make loop-model SEED=22``
       gives 30 of 30 pull-in cases within the stated bound, and every
       run of seeds 1, 2 and 3 locks within it (P8 for the switch).
       Top-level status in the README.
   * - C5
     - The loop engine's MAC operand selection had +64 ps of setup slack
       before placement.
     - medium
     - Operands are selected one cycle ahead into registers, with the
       41-cycle latency kept.
     - A synthesis of the loop engine alone gave 416 ps; ``tb_loop``
       bit-exact and at 41 cycles, pass. ``make synth`` of the whole
       design is in the README.
   * - C6
     - A CHAN_STATUS read in the cycle after the correlator consumed a
       commit saw commit-pending 0 with the old generation and enable.
     - medium
     - The pending unit keeps the consumed commit in the status until
       the stage cycle, with an assertion.
     - Top-level ``host_commit_pending`` polls the bit every cycle of
       start, reprogram, stop, refused, cancelled and restart commits,
       passes, and failed on the old design.
   * - C7
     - Two front-end resets while STOP holds the correlator merged, and
       the blocks between them were neither reported nor counted.
     - medium
     - The merge is kept and specified, and the abandoned blocks are
       added to BLOCKS_LOST.
     - Top-level ``fe_reset_merge``, passes, and failed on the old
       design. Blocks of an abandoned count still get no event
       (README known issues).
   * - C8
     - A LENGTH write to the signal table after a segment START changed
       the code length under a running search.
     - high
     - The START copies the length into one register that both its
       check and the search use.
     - Top-level ``acq_segment_start_race``, passes, and failed on the
       old design with an assertion.
   * - C9
     - The mutant runner passed ``TESTS=all`` for whole-bench rows, which
       ran no test and exited with an error, so those rows counted as
       killed untested.
     - medium
     - No test selection for whole-bench rows, a run passes only when it
       ran a test, and every named test runs on the unchanged design
       first.
     - ``make mutants``: the loop engine's rows killed by a full
       ``tb_loop`` run.

Review of the pull-in, C/N0 and ranking changes
-----------------------------------------------

The windowed FLL, the bit-edge search, the C/N0 estimator and the
acquisition's ranking values were reviewed by a reviewer who had only the
requirements and the changed loop-engine and acquisition documents, and
who worked the cases below with small NumPy models of the stated
arithmetic. Each finding is listed in the README's known issues until its
row says it is fixed.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run, and status
   * - P1
     - Third-order PLL, 20-period integrations, 5 Hz/s Doppler ramp.
       The edge search switches to one-period dumps, but ACC, which holds
       the ramp per update, is not rescaled, so VEL gains 100 Hz/s and
       the peak phase error is 132 degrees. Lock is lost and the
       search restarts.
     - high
     - ACC is kept in the scale of the next integration: every dump
       rescales it by ``2^s`` between short and ``N``-period
       integrations, the same factor the integrator gains use. A search
       given up on a loss of lock returns to ``N``-period integrations
       with ACC rescaled, where the loop relocks. Keeping the search on
       one-period integrations was tried and dropped: their Costas loop
       hung near a quarter cycle at 33 dB-Hz in ``tb_loop``.
     - Fixed. ``tb_loop`` ``search_ramp`` (third order, ``N = 20``,
       5 Hz/s, 40 dB-Hz): worst phase error from the first search dump
       to sync 0.081 cycle against a bound of 0.1 (0.219 on the design
       before the fix, which fails), and after a quarter-cycle phase step
       in the search the search is given up, the channel relocks and
       reaches sync with 12 valid bits.
   * - P2
     - 50 dB-Hz, 20 ms, tap shift 5. The noise power is the difference
       of two terms near 59,000 LSB whose true value is about 15 LSB, and
       the truncating CORDIC reads the envelope about 3 LSB high, so the
       estimate reads 2 to 6 dB high (0.9 to 2.6 dB at 10 ms).
     - high
     - The window keeps its first envelope and sums the later ones'
       deviations from it and their squares, so the noise term comes
       from noise-sized values and a constant CORDIC error cancels. The
       accuracy tables are rerun at each length's tap shift.
     - Fixed. ``make cn0-study``: 50 dB-Hz at 20 ms and tap shift 5
       reads -0.01 dB with a spread of 1.13 dB, and no entry of the
       table of ``N``-period windows has a bias past 0.05 dB from
       35 dB-Hz up. ``tb_loop`` test ``cn0_windows`` (20 ms, tap
       shift 5, 50 dB-Hz: the mean and the spread of 8 windows; on the
       engine before the fix the windows read the same value each time,
       the noise term having collapsed, and the test fails).
   * - P3
     - 30 dB-Hz at 1 ms: bias -3.3 dB and spread 10.3 dB per window of
       32, which the document states as not bounded.
     - high
     - The window is tied to the integration length when the profile's
       new bit ``cn0_extend`` is set: ``2^(w + e)`` updates, ``e`` the
       largest value of 3 or less with ``2^e L <= 8`` (256 updates at
       1 ms for ``w = 5``). Profiles without it keep ``2^w``, so that a
       window still fits in a 100 ms outage there.
     - Fixed. ``make cn0-study CN0_ARGS=--floor``: 30 dB-Hz at 1 ms
       reads -0.18 dB with a spread of 1.94 dB (4 of 2,000 windows read
       0, as the specification states), and every entry from 30 to
       50 dB-Hz and 1 to 20 ms has a stated bias and spread. ``tb_loop`` test
       ``cn0_windows`` (1 ms, 30 dB-Hz) and ``make loop-model``.
   * - P4
     - The example tracking profile's code-lock threshold of 30 dB-Hz
       with 1 ms and windows of 32 is reached by 21.6 % of noise-only
       windows.
     - medium
     - Threshold of 32 dB-Hz or more, or windows of 128.
     - Fixed. The example sets ``cn0_extend`` and a threshold of
       32 dB-Hz, and with the longer windows of P3 ``make cn0-study
       CN0_ARGS=--floor`` finds no noise-only window of 2,000 at
       32 dB-Hz with 1 ms (8 reach 30 dB-Hz), and none at 30 dB-Hz from
       2 ms on.
   * - P5
     - In one-period search dumps with tap shift 5, the lock test's
       power terms fall to a few LSB, so lock reduces to a sign test and
       flickers at 40 dB-Hz for ``N`` of 10 and more.
     - medium
     - During the search the lock test runs on lock groups, the sums of
       the one-period prompts over ``N`` periods, so its powers are those
       of an ``N``-period integration. Between group ends the lock filters
       and flag hold. The test has its own MAC operations (13, 14 and 21).
     - Fixed. ``tb_loop`` ``search_lock``: with tap shift 5 and
       ``N = 20`` a carrier held 35 degrees off clears the lock flag in
       the search (the design before the fix keeps it set for 500 dumps,
       which fails), and at 40 dB-Hz the flag is set on every one-period
       search dump whose carrier was held.
   * - P6
     - Below about 32 dB-Hz the one-period lock ratio falls under the
       threshold, so the search aborts and restarts and bit sync stalls.
     - medium
     - Lock decided on ``N``-period energy during the search (the lock
       groups of P5).
     - Fixed. ``tb_loop`` ``search_lock``, ``N = 20``: the search is given
       up 2 times at 30 dB-Hz and 0 times at 33 dB-Hz before sync, against
       a bound of 4 (43 and 6 times on the design before the fix, which
       fails). Sync at 30 dB-Hz took 1,621 dumps, because the Costas loop
       on one-period updates is weak there.
   * - P7
     - Sync can be declared in a dump whose computed lock is clear, and
       the document's rules then give both ``align = 1`` and
       ``align = 0``. Under ``align = 0`` with ``N = 4`` no bit ever
       completes.
     - medium
     - The loop engine document now states that the declaring dump
       realigns whatever its lock flag, as the RTL and the model did.
     - Fixed. ``tb_loop`` ``bit_profiles``: with ``N = 4`` and
       ``Nb = 20`` the declaring dump completes a lock group that clears
       the lock, gives ``align = 1`` and ``int_count = 3``, and the
       following bits complete on the edge and are valid.
   * - P8
     - The pull-in bound rests on the carrier staying within 25 Hz after
       the switch, which is not PLL lock, and bit sync after the switch
       is neither measured nor bounded.
     - medium
     - Both measured on the reference model and stated in the loop
       engine document (pull-in section), and the pull-in sweep of
       ``make loop-model`` now fails a run whose lock flag is not set
       again within 250 ms of the switch or whose bit sync takes over
       500 ms.
     - Fixed. The ``make loop-model`` pull sweep on seeds 22, 1, 2 and
       3 (120 runs) gives the figures of the loop engine document's
       pull-in section, where three of the 60 third-order runs fail
       after the switch (README known issues).
   * - P9
     - The issue schedule selects PS's operands in cycle 26, but G leaves
       the MAC at cycle 27 and is not in the bypass list.
     - medium
     - The document's table now matches the RTL: ``T1`` at 27, ``PS``
       at 29 and ``PN`` at 30, so ``G`` leaves the MAC at 27 before
       ``PS``'s operands are selected at 28. No cycle of the RTL moved.
     - Fixed. The datapath's schedule assertions (MAC tag at each result
       step) hold in every ``tb_loop`` test, and the command latency is
       41 cycles (limit 48).
   * - P10
     - With ``N > 1`` the window takes no search dump, so C/N0 stays 0
       from a commit until sync plus a whole window (at least 640 ms at
       20 ms and 32 updates), and windows of unaligned integrations read
       about 23 dB-Hz for a strong signal.
     - medium
     - Feed the aligned search dumps into the window with their own
       offset, and mark windows of unaligned integrations invalid.
     - Fixed. One-period integrations fill their own windows with the
       offset ``2560 log10 N``, ``N``-period ones count only after sync,
       and other continuous updates leave the window as it is.
       ``tb_loop`` test ``cn0_windows`` (4 ms, sync threshold 15, first
       estimate from the search) and the model self-test. The first
       estimate still needs one window of search (256 ms for
       ``w = 5``) or sync plus one window.
   * - P11
     - One invalid dump every 5 ms clears the FLL window each time, so
       the FLL never acts and the PLL alone cannot pull in from 250 Hz.
     - low
     - A short path, and the unmeasured full update after it, keep
       ``SC``, ``SD`` and ``J``. Only a discontinuity clears them.
     - Fixed. ``tb_loop`` ``fll_windows``: one invalid dump in five
       gives 4 window ends in 60 dumps, each at the prompt's advance
       (none on the design before the fix, which fails).
   * - P12
     - ``fll_window = 1`` cancels the signal in a window that holds one
       bit change.
     - low
     - A field of 1 gives windows of four pairs (and 5 to 7 give 16),
       stated in the loop engine document and the interface document's
       profile table.
     - Fixed. ``tb_loop`` ``fll_windows``: with a field of 1 the windows
       end at pairs 4 and 8 (at pair 2 on the design before, which
       fails).
   * - P13
     - Lowering ``fll_window`` while a window is open leaves the equality
       test unmet until the 5-bit count wraps.
     - low
     - The window ends on ``J' >= M``.
     - Fixed. ``tb_loop`` ``fll_windows``: six pairs into a window of
       16 the field is lowered to 2, and the window ends at the next pair
       (no end on the design before, which fails).
   * - P14
     - ``N = 3`` with ``Nb = 20`` reports sums over three data bits as
       valid bits.
     - low
     - Bit synchronization is on only where ``N`` divides ``Nb``. Other
       profiles get no search, no sync and no bits, as the interface
       document's profile table now says.
     - Fixed. ``tb_loop`` ``bit_profiles``: ``N = 3`` with ``Nb = 20``
       gives ``align = 0`` on 60 dumps and no sync (the design before
       searched, which fails).
   * - P15
     - The ranking value's detection rate of 97.8 % was measured on the
       trials it was chosen on, and the floating-point budget on another
       seed gives the ranking value and the cell alone the same 96.9 %.
     - high
     - Estimate on fresh seeds with a paired test against the cell
       alone, and keep cell values if the gain is not significant.
       Done: on 4,000 held-out trials (seeds 201 to 204) neither the lag
       neighbour nor the previous bin gains significantly, so the ranking
       stage is removed and peaks are cell values again.
     - Fixed. ``make acq-peaks ACQ_SEED=201 ACQ_SEEDS=4 ACQ_TRIALS=1000
       ACQ_VARIANTS=cell,lag_half,previous_bin`` (acquisition document,
       peak statistic), the cell alone 96.65 %. ``make acq`` has not
       completed on cell values (README known issues).
   * - P16
     - The fixed-point trials gain 14 and lose 7 against the cell alone
       (p = 0.19), so the gain that justifies two line banks and a new
       peak meaning is not shown.
     - medium
     - As P15, on at least 4,000 held-out trials. Exact McNemar test at
       5 %: the lag neighbour gains 37 and loses 25 (p = 0.16), the
       previous bin gains 58 and loses 46 (p = 0.28). The stage and its
       two line banks are removed.
     - Fixed. Same run as P15.
   * - P17
     - The trial counts of the ranking table do not match the stated
       1,000 trials for each of two seeds.
     - low
     - State which trials were counted.
     - Fixed. The acquisition document names the trials of each run
       (trials 0 to 499 of seeds 101 and 102, 0 to 199 of seeds 103 and
       104, 0 to 999 of each of seeds 201 to 204), every one counted.
   * - P18
     - Hypotheses on either side of a segment boundary sit in different
       lines and take zero as their missing neighbour, 1.76 dB worse
       than the same offset inside a segment.
     - low
     - Overlap segments by one hypothesis, or carry the edge cells.
       Closed by P15: cells take no neighbour, so a hypothesis at a
       segment boundary is ranked like any other.
     - Fixed. ``acq_segment`` and ``acq_handover_segment`` (``make
       test``) pass on cell values, bit-exact against the NumPy model.

Review of the reworked loop engine
----------------------------------

The loop-engine document after the lock-test, bit-sync and C/N0 rework was
reviewed by a reviewer who had only the requirements and that document,
and who worked the cases below with NumPy models of the stated arithmetic
and floating-point loop simulations. The open findings are listed in the
README's known issues.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run, and status
   * - L1
     - An overflow every 200 ms on a 1 ms channel (``W = 256``), or one
       invalid dump every 5 ms. The short path emptied the C/N0 window,
       so no window completed, and CN0 and code lock kept their last
       values for as long as it went on.
     - high
     - The short path leaves the C/N0 window as it is, as it leaves the
       FLL window, and only a discontinuity empties it.
     - Fixed. ``tb_loop`` test ``cn0_windows`` (1 ms at 45 dB-Hz with an
       invalid dump every 100 dumps: three windows within the bound).
       The suggested backstop, clearing code lock after a number of
       invalid dumps, is not built: with every dump invalid the status
       still keeps its last values.
   * - L2
     - ``N = 3`` or 7 with ``Nb = 20`` and data bits: bit sync is off, so
       every ``N``-period integration counts although it straddles bit
       edges, and the estimate reads 1.6 to 19 dB low.
     - medium
     - Count ``N``-period integrations only where ``N`` divides ``Nb`` and
       sync is set, or refuse such profiles.
     - Open.
   * - L3
     - ``cn0_window`` lowered in a live profile in mid-window: the window
       is evaluated with the new length over sums of the old one, and
       reads far off.
     - medium
     - None. Software changes a profile only while no hardware-loop
       channel uses it (interface document, "Ordering and shared
       resources"). The evaluation
       tests ``COUNT >= W``, so the count cannot wrap and one window is
       affected.
     - Rejected.
   * - L4
     - Third-order PLL, ``N = 20``, Doppler ramp, through an edge
       search: ACC is scaled by 16 instead of 20, and the peak phase
       error reaches 0.197 to 0.25 cycle.
     - medium
     - Rescale ACC by exactly ``N``, and move VEL by the shift of the
       integration centre.
     - Open.
   * - L5
     - All 64 channels dump in one block while ``rec_ready_i`` stays low
       for 6,240 cycles: the commands wait for the record path and miss
       the next block boundary.
     - medium
     - Keep the commands independent of the record path, or bound the
       backpressure in the interface.
     - Open.
   * - L6
     - The profile for outage detection (1 ms, ``cn0_extend`` clear,
       ``W = 32``) with the example threshold of 32 dB-Hz: noise alone
       sets code lock in 7.6% of windows.
     - medium
     - State the noise-only floor of such windows and the threshold it
       needs.
     - Fixed in the document: 7.5% of noise-only windows reach 32 dB-Hz
       and at most 36.9 dB-Hz in 20,000 (``make cn0-study
       CN0_ARGS="--floor --no-extend --trials 20000"``), so such a
       profile needs 38 dB-Hz or more.
   * - L7
     - A handover from the adjacent acquisition bin (250 to 750 Hz off)
       can end in a Costas false lock at 500 Hz or run away, and the
       pull-in study covers only 250 Hz.
     - medium
     - Bound the handover error on the acquisition side, or widen the
       pull-in study and detect the false lock.
     - Open.
   * - L8
     - Edge-search windows at ``N = 20`` and tap shift 5 read +0.47 dB at
       30 dB-Hz in the reviewer's model at a lower input level, and more
       at lower levels, so the bound needs an input level.
     - low
     - State the input level that the tables assume.
     - Fixed in the document: the bound names 3,845 LSB of noise per
       component of a 1 ms integration before the tap shift, the level
       of ``make cn0-study``, and says which windows read higher below
       it.
   * - L9
     - An FLL window with ``M N >= Nb``: every pair straddles a bit edge
       and the summed angle is noise or reversed.
     - low
     - Make ``M N < Nb`` a profile rule.
     - Open.
   * - L10
     - The bit fields of state word 2 were one bit wider than the stated
       widths of ``DS``, ``SS`` and ``COUNT``.
     - low
     - Make the bit fields and the widths agree.
     - Fixed in the state table (35, 50 and 11 bits, as the RTL packs
       them).
   * - L11
     - Four same-cycle uses of a MAC result were not listed in the
       schedule: the logarithms of ``PN`` and ``PS``, ``LP`` and ``LD``,
       and the write of word 0.
     - low
     - List them.
     - Fixed in the document's issue-schedule section.

Review of the dithered carrier table
------------------------------------

The carrier table and its dither (specification, "Carrier NCO") replaced
a 16-entry table indexed by ``PHI[31:28]``, whose index stayed on one
entry for many integrations at a carrier offset of a few hertz. Each
version of the section was reviewed by a reviewer who had only the
requirements and that text, and who worked the cases below with NumPy
models of the table and floating-point loop and C/N0 simulations. D6
came from loop runs on the reference model rather than from a review of
the text.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run, and status
   * - D1
     - A 32-entry table dithered over two steps, whose neighbouring
       pairs sum to the right angle: averaged over the dither, the
       replica's length follows the phase from 2.55 to 4.24. At 1 to
       12 Hz the prompt's envelope changes from one integration to the
       next, and the C/N0 estimate reads 4.6 dB low at 45 dB-Hz (1 ms)
       and 15 dB low at 20 ms.
     - high
     - A table whose runs of four entries sum to the phase with lengths
       of 10 to 11.3, dithered over four steps (length 2.5 % rms).
     - Fixed. ``tb_top`` test ``jitter_low_short`` checks the C/N0 of
       every channel at 0, ±3 and ±12 Hz; it failed on the two-step
       table (errors of -4.25 to +2.18 dB on five channels against a
       2.04 dB bound).
   * - D2
     - The dither a function of the block offset alone, and a carrier
       that advances by a multiple of a quarter cycle per block (``F`` a
       multiple of 2^32/2048): every block meets the same pairs of phase
       and dither. PLL jitter 1.66 to 1.78 times theory at -8 kHz and
       2.15 to 2.22 at -16 kHz (2.048 Msps).
     - medium
     - XOR the reversed offset with the reversal of ``91 b mod 512``,
       with ``b`` the block index. The reviewer's loop gave 1.04 to 1.08
       at those rates and at 0 to 700 Hz.
     - Fixed. ``make jitter`` and ``make loop-model`` run ±8,000.3 Hz at
       4.096 Msps (a quarter cycle per block plus 0.3 Hz).
   * - D3
     - "Any 2^m consecutive offsets take 2^m evenly spaced dither
       values" holds only for runs that start at a multiple of 2^m.
     - low
     - Say so.
     - Fixed in the text.
   * - D4
     - The table's loss for C/N0 holds only when the phase sweeps about a
       cycle per integration. At a fixed phase it is different.
     - low
     - Give both figures.
     - Fixed in the text (0.39 dB swept, 0.24 to 0.51 dB at a fixed
       phase).
   * - D5
     - The worst angle of the averaged replica was computed on the index
       bits only. Against the full 32-bit phase it is 1.06 degrees.
     - low
     - Quote the full-phase figure.
     - Fixed in the text.
   * - D6
     - Eight satellites at 0, +3, -3, +12, -12, 0, +3 and -3 Hz. With
       the block term ``R(91 b mod 512)`` the table's error, correlated
       with another satellite's code, is nearly the same in every
       millisecond near zero offset and falls inside the PLL's band.
       ``make carrier-study CARRIER=table`` (seed 22, 8 s) read 1.216
       times theory pooled and 1.392 on channel 0, against 1.097 with
       ``CARRIER=exact``.
     - medium
     - Form the block term from ``c = b XOR ((b >> 2) AND 3)``, which
       reorders the four blocks of each millisecond from one millisecond
       to the next and keeps the term a permutation of 512 blocks.
     - Improved, not closed. The same run reads 1.161 pooled and 1.156
       on channel 0, and 1.277 on channel 2 (-3 Hz). ``tb_top`` test
       ``jitter_low_short`` reads 1.093 pooled. The offset runs of
       ``make loop-model SEED=22`` read 1.079 to 1.160.
