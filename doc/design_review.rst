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

