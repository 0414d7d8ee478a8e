Design review
=============

The plan of the engine was reviewed before design work by reviewers who
had only the requirements and the plan, and again later from the
requirements alone. Each finding below is a concrete case that broke the
plan, the fix now in the design, and the test or run that covers it. The
status column says what that test shows on the current design. Rows for
units that are not built yet (loop engine, acquisition engine) carry the
rule that the specification now states and the test that the test plan
holds for them.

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
       bit-exact against the model, pass. Hardware-loop cases wait for
       the loop engine.
   * - R2
     - A commit hands a hardware-loop channel to another PRN and Doppler,
       but the old pending command and the old loop state stay in force.
     - high
     - A commit carries code state, rates, carrier phase, loop profile and
       mode. At its visit the pending command is discarded, the generation
       advances and a loop-init item resets the loop state. Stale commands
       are dropped.
     - Command discard and generation: ``tb_corr`` test ``rate_epoch``
       (a waiting command cancelled by a commit), passes. Loop-init and
       hardware-loop handover: not built yet (loop engine).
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
     - Not built yet (loop engine). The dump already carries the period
       index and the invalid flag that the rule needs.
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
     - Not built yet (loop engine).
   * - R9
     - A 97 % true detection rate fails a fixed 100-trial test about one
       time in 12.
     - high
     - Replica matched to the boxcar decimator and fixed-point loss under
       0.3 dB, confirmed by a NumPy model before RTL.
     - Not built yet (acquisition engine).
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
     - Not built yet (acquisition engine).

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
     - Not built yet (loop engine). The rule is in the test plan of the
       loop engine.
   * - S4
     - A word dropped during snapshot capture shifts the last part of the
       snapshot, and the search reports a wrong code phase as a normal
       peak.
     - high
     - The capture checks word-index continuity. On a gap it aborts, marks
       the snapshot invalid, reports the error and refuses searches on it.
     - Not built yet (acquisition engine). The rule is in the test plan
       of the acquisition engine.
