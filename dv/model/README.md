# Reference model

The reference model computes, bit for bit, the records that the correlator
and the code generator produce: dumps, measurements and correlator events,
as the 64-byte records of the interface document with the sequence number
left at zero. It also holds the loop engine (`mgb_model_loop.cpp`), which
adds the loop results to the records and returns the NCO commands. It is
written from the specification and the loop engine specification alone. The
arithmetic is in C++ (`mgb_model.cpp`, `mgb_model_loop.cpp`) and the
testbenches use it through DPI-C and the classes `mgb_model_pkg::mgb_model`
and `mgb_model_pkg::mgb_loop_model`.

The model is driven at the level of the block stream. Host requests posted
between two `block()` calls count as accepted before the visits of the
second block. Every `block()` call visits the enabled channels of that
block in ascending channel order and appends the expected records to three
queues, one per ring. A testbench compares each record of a ring in queue
order, except that the events of one block step (the same `group`) may
come in any order, because the documents do not order them.

## SystemVerilog API

| Method | Meaning |
|---|---|
| `new()`, `reset()` | a model in the state after a core reset |
| `set_option(option, value)` | `OptBlockLostEvent` (event 7), `OptEpochOffEvent` (a cancelled schedule marked on restart markers and reported in beat 4 of event 9), `OptRestartEvents` (events 3, 6, 11 and 9 of a restart), `OptCheckClosedForm`, `OptLoopStaleEvent` (event 5 for a loop command whose generation is stale), `OptRestartLoopCommandEvent` (event 6 for a loop command that a front-end restart clears); all default to 1. `OptLoopEngine` (default 0) passes every record through the loop engine and applies its commands; with 0 the records are those the correlator makes |
| `set_signal(entry, mgb_signal_t)` | one signal-table entry |
| `code_write(word, data, strobes)` | code-memory word `word` (bit address / 32), byte strobes |
| `commit(mgb_commit_req_t)` | a commit or a cancel; returns `CommitOk`, `CommitBusy`, `CommitFull` or `CommitInvalid` for an add, and 1 when a cancel removed a pending commit |
| `fill_lfsr(inout mgb_commit_req_t)` | sets the LFSR states and counts of a commit for chip `code_index - 1` (modulo the code length), stepped from the initial states of its configuration word |
| `lfsr_for_chip(signal, init1, init2, chip, s1, s2, c1, c2)` | the LFSR pair after `chip` steps from the initial states |
| `command(mgb_cmd_req_t, generation = -1)` | a host NCO command; returns `CommandOk`, `CommandNotEnabled` or `CommandHardwareLoop`; -1 stamps the channel's generation |
| `command_at(mgb_cmd_req_t, effective_block, generation = -1)` | a command whose block of effect is known from the engine's event record; the model applies it there and warns if that block contradicts its target |
| `epoch_schedule(enable, start, period)` | the measurement-epoch schedule |
| `put_word(word_index, data)` | one 64-bit sample word, lane 0 in bits 7:0, I in the low nibble |
| `block(mgb_block_t)` | processes a ready, lost or restart item, tags it from the schedule and returns the `mgb_block_tag_t` |
| `block_tagged(mgb_block_tag_t)` | processes an item with a tag given by the caller |
| `pop(ring, item)`, `peek(ring, position, item)`, `remove(ring, position)`, `pending(ring)` | the expected records; `item` is an `mgb_expect_t` with `record`, `group` (block step), `channel` (visit, -1 for block-level records) and, for a dump, `rates_known` set with the `carrier_rate` and `code_rate` of its item's loop fields (the rates in force before the commit for a truncated dump, the visit's rates for any other) |
| `set_profile(profile, mgb_loop_profile_t)` | the eight words of a loop profile |
| `loop_mode_at(channel, hw_loop, block)` | a loop-mode change at the block that the engine's event 11 reported, as `command_at` does for host commands. A change that a front-end restart cancelled is posted with the next block, and the restart step reports its cancel |
| `hw_loop(index)`, `loop_status(index)` | a channel's loop mode, and the loop status that its next measurement record would carry |
| `channel(index)` | an `mgb_model_channel_t`: enable, error, accumulating, generation, NCO state, `int_count`, `period_index`, pending commit and command |
| `clear_error(index)` | clears a channel's error flag (CHAN_ERROR write) |
| `next_block()` | the block index the model expects next |
| `warnings()` | model warnings since the last call, such as a block out of sequence, a ready block without all its words, a commit index not below the code length, or stepped NCO state that differs from the closed form |

The C entry points behind the class are the `mgbm_*` functions of
`mgb_model_dpi.cpp`, each taking the handle returned by `mgbm_new()`.

## Hardware loops in the full model

With `OptLoopEngine` set, the model sends every record of a visit through
the loop engine in the correlator's order, with the channel's loop mode,
profile, integration length and rates in the item. A commit sends a
loop-init item from the committed rates after its truncated dump, whatever
the new mode. A loop-mode change applies at the start of the visit of the
block given to `loop_mode_at`: the generation advances, event 11 is
emitted (detail bit 0 the new mode) and, for a change to hardware loops, a
loop-init item carries the channel's current rates ahead of the visit's
dump. A command comes back within the visit that follows its dump, so its
generation is compared once that visit is done: a stale command is
dropped and reported as event 5 (`OptLoopStaleEvent`, channel's current
generation, the block being processed), and a current one with
`has_command = 1` waits for the channel's next visit, where it replaces
both rates from sample 0 and, with `align = 1`, the channel's `int_count`.
A commit discards a waiting loop command and reports it cancelled, as it
does a host command. Applied loop commands make no event. The
command-pending bit of `channel()` shows a waiting command of either kind.

A front-end restart clears the waiting command of every channel, host or
loop, and reports a host command as cancelled (event 6 with the front-end
flag and block 0). It then cancels every loop-mode change that has not
applied, in ascending channel order, each reported as event 11 with the
front-end flag, block 0, the channel's generation and the requested mode
in detail bit 0. The channel keeps its mode and generation. The restart
event comes last.

Four of these rules are the model's reading of documents that leave them
open, and the top-level testbench may need options for them: the block
and ordering of the stale-command event, whether a stale command with
`has_command = 0` is reported, the cancel report of a loop command that a
commit discards, and whether a restart reports the loop command it clears
(`OptRestartLoopCommandEvent`). The specification lists only host commands
among the cancels that a restart reports, while the interface's event
order names command cancels without saying which.

## Loop engine alone

`mgb_loop_model` is the loop engine with its own 64 channel states, for
the unit testbench:

| Method | Meaning |
|---|---|
| `new()`, `reset()` | every channel's loop state unknown, as after a reset of the engine |
| `set_profile(profile, mgb_loop_profile_t)` | one profile |
| `item(mgb_loop_item_t)` | one item in visit order; returns an `mgb_loop_out_t` with the record (`has_record`, `rec`) and the command (`has_command`, `cmd`) that it gives |
| `state_valid(channel)` | a loop-init has written the channel's state since `reset()` |
| `warnings()` | a dump of a hardware-loop channel whose state was never initialized |

The arithmetic units (`cordic`, `mac`, `recip_seed`, `recip_newton`,
`log_level`) and `Loop::status_of` are plain C++ functions in
`mgb_model_loop.h`, and the C entry points are the `mgbl_*` functions of
`mgb_model_loop_dpi.cpp`.

One point of the loop engine specification is read as follows. A bit
completes at every dump whose bit position reaches the edge, short path
included, and a short path in sync marks the bit bad before that, so such a
bit leaves with its valid flag clear.

## Self-checks

`make -C dv/model test` builds the model alone and checks the loop
engine's tables against the values printed in its specification, the
CORDIC against `atan2` (angle within 3.7 + 2^16/|v| units of 2^-16 cycle,
gain within 8/|v|), the MAC's rounding, the reciprocal seed and Newton
step over every mantissa against the specification's bounds, the
logarithm against 0.557 units, the Costas, FLL and early-minus-late
discriminators against double-precision formulas (4.7 + 2^16/|P|, 8 and 4
units), the step responses of the second- and third-order PLL, the FLL,
the first-order DLL and the carrier aiding against the continuous-time
gains (1 %), bit sync and data bits on a synthetic 20 ms bit stream with
the edge at three positions, the windowed whole-cycle FLL (its angle only at
window ends, unmoved by a bit change inside the window, its gain applied
once per window, and its gate in PLL lock), the edge search and realignment of 4- and
5-period integrations from every starting offset on a plant that runs each
integration for the length the last command set, the C/N0 estimate (its envelope gain and
window bias table, the envelope correction computed from its formula with
the ends the specification gives, one window against the estimator's
formula in double precision within 0.2 dB, the mean of 400 windows of
Gaussian prompts at 45 dB-Hz, 400 windows of noise alone against the
share of zero readings the specification gives, and the window restart
after a discontinuity), and hardware
loops inside the full model. It
also checks the carrier table and its dither against the rules of the
specification (entries within 3, each a quarter turn of the entry eight
before it, sums of four neighbours within 0.95 degrees of their phase and
10 to 11.3 long, the dithered angle within 1.06 degrees and 0.54 rms, its
slope and length, the table's loss of 0.39 dB, the even spread of the
dither over aligned runs in every block, and the worked and hand-computed
index examples), GPS C/A PRN 1 and 2 against the
phase-selector construction (PRN 1 starts 1100100000), the reload count of
an L5-style register, the BOC formula, a hand-computed dump of a constant
input, saturation over a long integration, commit, command, lost-block,
channel-error and restart events, a restart with a loop command and
loop-mode changes pending, and 200 random channels against a
brute-force sum over absolute sample indices.

## Loop runs on the model

`mgb_loop_sweep.cpp` drives the full model with the front-end model
(`dv/plant`) block by block, with hardware loops on, and checks what the
top-level loop tests check: the C/N0 sweep against the specification's
bound, the pull-in sweep with the switch to the tracking profile, the
realignment from every offset, loss of lock and recovery, and the jitter
runs (the test `jitter`, then the tests `jitter_offset_*` at each carrier
offset of `JITTER_OFFSETS`, by default 0, 3, -3, 12, -12, 8000.3 and -8000.3 Hz, where the
DLL is only reported). Because the model is bit-exact with the engine, these runs show the
engine's behaviour on the same kind of stimulus in minutes instead of
hours. They are not a substitute for the top-level tests, which compare
the engine with the model record by record. `make loop-model` at the top
runs them all (`SEED`, 22 being the seed of the top-level bench's front
end); `make -C dv/model sweep`, `pull-sweep`, `realign`, `recovery` and
`jitter` run one each. A trailing channel number on the C/N0 sweep
(`mgb_loop_sweep PERIODS DYNAMIC WINDOWS SEED CHANNEL`) prints that
channel's tracking every 20 ms. `mgb_loop_sweep jitter SEED OFFSETS SETTLE_MS
MEASURE_MS` runs the jitter with the carrier offsets of the comma-separated
list taken in turn by the eight channels, so `0,3,-3,12,-12,0,3,-3 300
1200` is the run of `jitter_low_short`.

## Carrier-table study

`make carrier-study CARRIER=name STUDY_RUN="..."` runs one loop run of
`mgb_loop_sweep` (its arguments in `STUDY_RUN`, by default the jitter run
of `SEED`) on a study build of the model. The build copies
`mgb_model.cpp` into the build folder and replaces the two wipe-off lines
with a call to `study_wipe()` of `mgb_carrier_study.cpp`, so the model
that the testbenches use keeps no study switch. The replicas are:

| `CARRIER` | Replica |
|---|---|
| `table` | the specified table and dither, bit for bit the product model |
| `table_scaled` | the same, every wiped sample times 16 |
| `exact` | `exp(-j theta)` of the full 32-bit phase at the table's mean gain of 2.68, times `MGB_CARRIER_SCALE` (16 unless set) and rounded |
| `fine32` | the dithered index into exact entries at `(k - 1.5)/32` cycle |
| `angle`, `length` | the table's angle at the mean gain, or the exact phase at the table's length |
| `table16`, `table16_scaled` | the earlier 16-entry table indexed by `PHI[31:28]` without dither, and the same times 16 |
| `dither_ms`, `dither_xor`, `dither_xor4` | the table with these block terms of the dither: `(91 b mod 512) XOR ((b >> 2) mod 4)`, `91 (b XOR ((b >> 2) mod 4)) mod 512` (the specified term, so the same as `table`), and the latter with bits 3:2 of `b` also turned by bits 5:4 |

The gain matters beyond the signal-to-noise ratio. At 30 dB-Hz with 2 ms
integrations the PLL lock detector works near its truncations at the
table's gain, so a replica at 16 times the gain holds the lock flag more
often than the same replica at the table's gain. Replicas are therefore
compared at one scale (`table_scaled` against `exact`), or at the table's
gain (`MGB_CARRIER_SCALE=1`). The C/N0 sweep's truth subtracts the table's
loss of 0.39 dB whatever the replica, so another replica reads high by the
difference of the losses.

The loop runs take a few study settings from the environment, in the
product build as well. They leave every run as it is when unset.

| Setting | Run | Effect |
|---|---|---|
| `JITTER_SATELLITES=0,5` | jitter | only the listed satellites are in the signal, the noise unchanged |
| `JITTER_PHASES=41.3,...` | jitter at carrier offsets | the satellites' code phases in chips |
| `PULL_SWITCH_MEAN=20` | pull-in | the switch commit takes the mean carrier rate of the channel's last 20 measurements instead of the last one |
| `SWEEP_CN0_SHIFT_DB=-0.39` | C/N0 sweep | every satellite's C/N0 moved in the front end, the cases and their bounds unchanged |

The pull-in sweep prints `switch_hz`, the error of the carrier rate that
the switch commit carries against the truth at its measurement.
