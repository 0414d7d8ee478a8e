# Reference model

The reference model computes, bit for bit, the records that the correlator
and the code generator produce: dumps, measurements and correlator events,
as the 64-byte records of the interface document with the sequence number
left at zero. It is written from the specification alone. The arithmetic
is in C++ (`mgb_model.cpp`) and the testbenches use it through DPI-C and
the class `mgb_model_pkg::mgb_model`.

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
| `set_option(option, value)` | `OptBlockLostEvent` (event 7), `OptEpochOffEvent` (a cancelled schedule marked on restart markers and reported in beat 4 of event 9), `OptRestartEvents` (events 3, 6 and 9 of a restart), `OptCheckClosedForm`; all default to 1 |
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
| `pop(ring, item)`, `peek(ring, position, item)`, `remove(ring, position)`, `pending(ring)` | the expected records; `item` is an `mgb_expect_t` with `record`, `group` (block step) and `channel` (visit, -1 for block-level records) |
| `channel(index)` | an `mgb_model_channel_t`: enable, error, accumulating, generation, NCO state, `int_count`, `period_index`, pending commit and command |
| `clear_error(index)` | clears a channel's error flag (CHAN_ERROR write) |
| `next_block()` | the block index the model expects next |
| `warnings()` | model warnings since the last call, such as a block out of sequence, a ready block without all its words, a commit index not below the code length, or stepped NCO state that differs from the closed form |

The C entry points behind the class are the `mgbm_*` functions of
`mgb_model_dpi.cpp`, each taking the handle returned by `mgbm_new()`.

## Self-checks

`make -C dv/model test` builds the model alone and checks the sine and
cosine table against its formula, GPS C/A PRN 1 and 2 against the
phase-selector construction (PRN 1 starts 1100100000), the reload count of
an L5-style register, the BOC formula, a hand-computed dump of a constant
input, saturation over a long integration, commit, command, lost-block,
channel-error and restart events, and 200 random channels against a
brute-force sum over absolute sample indices.
