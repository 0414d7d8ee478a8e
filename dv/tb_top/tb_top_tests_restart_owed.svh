// Front-end restarts while an earlier restart still waits under STOP

localparam int unsigned OwedChannels = 6;
localparam int unsigned OwedSoftware = 2;
localparam int unsigned OwedCommitFirst = 8;
localparam int unsigned OwedCommits = 7;
localparam int unsigned OwedLateChannel = 15;
localparam int unsigned OwedWatched = 16;
localparam int unsigned MergeChannels = 4;
localparam int unsigned MergeCommits = 6;
localparam int FrontEndFlag = 1 << EventFlagFrontEnd;

// fe_clk_i at 10.24 MHz. Word 0 of a count reaches the ring about 31 edges
// after the first edge that may take a sample (interface, "Sample crossing
// latency"), 3.0 us or 1,450 core cycles at this rate. When STOP is cleared at
// that edge, the correlator must first finish a lost block of seven visits
// (688 cycles by the progress bound), handle the first restart and pass the
// ready block of the middle count (128 cycles) before the slot that word 0
// needs is free. At 40.96 MHz the same steps would have 365 cycles, and word 0
// could meet a busy slot, which the specification allows.
localparam real OwedFeHalfNs = 4.0 * FullFeHalfNs;

bit [31:0] owed_status[OwedWatched];

function automatic int sat_prn(int sat);
  int prns[8] = '{1, 4, 9, 13, 17, 22, 27, 30};
  return prns[sat % 8];
endfunction

// fe_rst_ni low for three fe_clk_i cycles, released between rising edges
task automatic fe_reset_short();
  /*verilator no_inline_task*/
  @(negedge fe_clk);
  fe_rst_n = 1'b0;
  repeat (3) @(negedge fe_clk);
  fe_rst_n = 1'b1;
endtask

// STOP goes in as soon as BLOCK_INDEX reads block, while block + 1 still fills
task automatic stop_after(longint unsigned block, string what, output longint unsigned stopped_at);
  /*verilator no_inline_task*/
  longint unsigned done;
  bit [31:0] status;
  int unsigned tries = 0;
  do begin
    read_block_index(done);
    tries++;
  end while (done < block && tries < 50000);
  expect_true(done == block, $sformatf("%s: BLOCK_INDEX %0d while waiting for block %0d", what, done, block));
  reg_write(RegCtrl, 32'h1);
  tries = 0;
  do begin
    reg_read(RegStatus, status);
    tries++;
  end while (!status[StatusStoppedBit] && tries < 1000);
  expect_true(status[StatusStoppedBit], $sformatf("%s: STATUS.STOPPED low under STOP", what));
  read_block_index(stopped_at);
endtask

// ---------------------------------------------------------------- event lists
function automatic string event_token(int code, longint unsigned channel, longint unsigned block, int flags,
                                      longint unsigned detail = 0, longint unsigned epoch_off = 0);
  string text = $sformatf(" %0d:%0d@%0d", code, channel, block);
  if (flags != 0) text = {text, $sformatf("/f%0d", flags)};
  if (code == int'(EvFrontEndRestart)) text = {text, $sformatf("/d%0h/e%0d", detail, epoch_off)};
  if (code == int'(EvLoopMode)) text = {text, $sformatf("/d%0h", detail)};
  return text;
endfunction

// Every event from index from on as code:channel@block, with the flags and,
// for a restart, the channels stopped and the epoch bit
function automatic string seen_event_text(int unsigned from);
  string text = "";
  for (int unsigned k = from; k < seen_events.size(); k++)
    text = {text, event_token(int'(seen_events[k].beat2[7:0]), seen_events[k].header.channel, seen_events[k].beat1,
                              int'(seen_events[k].header.flags), seen_events[k].beat3, seen_events[k].beat4)};
  return text.len() == 0 ? " none" : text;
endfunction

function automatic int unsigned after_restarts(int unsigned from, int unsigned count);
  int unsigned found = 0;
  for (int unsigned k = from; k < seen_events.size(); k++)
    if (int'(seen_events[k].beat2[7:0]) == EvFrontEndRestart) begin
      found++;
      if (found == count) return k + 1;
    end
  return seen_events.size();
endfunction

// ---------------------------------------------------------------- channel states
task automatic save_channel_states();
  /*verilator no_inline_task*/
  for (int c = 0; c < OwedWatched; c++) reg_read(RegChanStatusBase + 16'(4 * c), owed_status[c]);
endtask

// After the restarts no watched channel is enabled, one that ran has its error
// flag, none has a commit or command pending, and each keeps the generation
// and loop mode it had under STOP
task automatic check_channel_states(bit [63:0] running, string what);
  /*verilator no_inline_task*/
  bit [31:0] value, want, lo;
  for (int c = 0; c < OwedWatched; c++) begin
    reg_read(RegChanStatusBase + 16'(4 * c), value);
    want = owed_status[c];
    want[ChanStatusEnabledBit] = 1'b0;
    want[ChanStatusErrorBit] = running[c];
    want[ChanStatusCommitBit] = 1'b0;
    want[ChanStatusCommandBit] = 1'b0;
    expect_true(value == want, $sformatf("%s: CHAN_STATUS_%0d %08h, was %08h under STOP, expected %08h", what, c,
                                         value, owed_status[c], want));
  end
  reg_read(RegChanEnableLo, value);
  expect_true(value == 0, $sformatf("%s: CHAN_ENABLE_LO %08h after the restarts", what, value));
  reg_read(RegCommitStatus, value);
  expect_true(value[7:0] == 0, $sformatf("%s: %0d commit entries in use after the restarts", what, value[7:0]));
  reg_read(RegChanErrorLo, lo);
  expect_true(lo == running[31:0], $sformatf("%s: CHAN_ERROR_LO %08h, expected %08h", what, lo, running[31:0]));
  reg_write(RegChanErrorLo, lo);
  for (int c = 0; c < 32; c++) if (lo[c]) model.clear_error(c);
endtask

// ---------------------------------------------------------------- two restarts, both handled
// First block from first on in which the satellite's code period ends between
// offsets 64 and 448, so that a channel tracking it has its boundary there
function automatic longint unsigned boundary_block(int sat, longint unsigned first);
  for (longint unsigned b = first; b < first + 200; b++)
    if (truth_at(sat, 512 * b + 64).code_phase > truth_at(sat, 512 * b + 448).code_phase) return b;
  return 0;
endfunction

// Channels at 2.048 Msps with the epoch schedule on, a host command pending
// on each software-loop channel and start commits far ahead. With hw set,
// channels 2 and up run hardware loops. The front end slows to 10.24 MHz once
// the engine runs.
task automatic owed_bring_up(bit hw, int unsigned channels, int unsigned commits);
  /*verilator no_inline_task*/
  longint unsigned done;
  select_front_end(1'b1);
  add_ca_sats(channels);
  if (hw) hw_bring_up(1'b1);
  else bring_up(1'b1);
  fe_half = OwedFeHalfNs;
  read_block_index(done);
  for (int c = 0; c < int'(channels); c++)
    if (hw && c >= int'(OwedSoftware)) commit_hw(c, c, sat_prn(c), done + 4, 0.0, 0.0, 1, ProfileTrack, 1'b1, 0.0);
    else commit_ca(c, c, sat_prn(c), done + 4);
  wait_channels_enabled(channels);
  read_block_index(done);
  set_epochs(1'b1, 512 * (done + 4) + 99, 1024 + 77);
  run_blocks(6);

  read_block_index(done);
  for (int k = 0; k < int'(commits); k++)
    commit_ca(OwedCommitFirst + k, k % channels, sat_prn(k % channels), done + 400 + k);
  for (int c = 0; c < int'(channels); c++)
    if (!hw || c < int'(OwedSoftware))
      issue_command(c, carrier_rate_of(-3100.0 + 830.0 * c + 40.0, fs_model), code_rate_of(CaChipRate, fs_model),
                    done + 300);
  run_blocks(4);
endtask

// STOP is set as soon as block s is done and the first reset comes halfway
// through block s + 1, which it loses. While its marker waits, a command
// replaces channel 0's and a start commit of channel 15 is written for block 1
// of the new count. The second reset comes halfway through block 1 of that
// count, after block 0 has reached the ring, so both markers are handled.
// STOP is cleared at the first edge that may take a sample of the newest
// count, so the correlator meets the second marker right behind the first
// restart, with one ready and one lost block between them. In block s + 1
// channel 15's commit is refused late, because its target is behind that
// block, and the block-lost event follows. The first restart cancels seven commits and the
// host commands of the software-loop channels and stops the six channels,
// with the epoch schedule on. Block 1 of the middle count is lost, and the
// second restart stops nothing. Three commits and an epoch written once both
// restart events are in memory must then apply and measure at block 0.
task automatic owed_restarts(bit hw);
  /*verilator no_inline_task*/
  string what = hw ? "two restarts under STOP, hardware loops" : "two restarts under STOP";
  longint unsigned done, stopped_at, old_block, boundary, clear_at;
  longint unsigned lost_before, drops_before, busy_before, lost_after, drops_after, busy_after;
  int unsigned epoch_old, from, tries, software;
  bit [63:0] running = (64'd1 << OwedChannels) - 1;
  bit boundary_seen = 1'b0;
  string want, seen;
  mgb_commit_req_t req;
  host_req_t item;

  owed_bring_up(hw, OwedChannels, OwedCommits);
  software = hw ? OwedSoftware : OwedChannels;
  if (hw) begin
    read_block_index(done);
    // The last channel dumps in the lost block, so the first restart has its
    // loop command to wait for (an invalid dump, whose command has no rates).
    boundary = boundary_block(OwedChannels - 1, done + 4);
    expect_true(boundary != 0, $sformatf("%s: no code-period boundary of channel %0d found", what,
                                         OwedChannels - 1));
    while (last_block_done + 3 < boundary) run_blocks(1);
  end
  hold_service();
  epoch_old = stream_epoch_now();
  read_block_index(done);
  if (!hw) boundary = done + 2;
  expect_true(done + 1 < boundary, $sformatf("%s: BLOCK_INDEX %0d, past block %0d", what, done, boundary - 2));
  stop_after(boundary - 1, what, stopped_at);
  old_block = fe_samples() / 512;
  note($sformatf("%s: stopped after block %0d with the front end at sample %0d of block %0d", what, stopped_at,
                 fe_samples() % 512, old_block));
  expect_true(old_block == stopped_at + 1 && fe_samples() < 512 * old_block + 256,
              $sformatf("%s: front end at sample %0d when STOP held after block %0d", what, fe_samples(),
                        stopped_at));

  core_cycles(500);
  drain_ring(2);
  from = seen_events.size();
  seen_meas.delete();
  service_irq();
  irq_seen = 0;
  read_counter(RegBlocksLost, lost_before);
  read_counter(RegFifoDrops, drops_before);
  read_counter(RegSlotBusy, busy_before);
  save_channel_states();
  allow_lost(epoch_old, old_block, old_block);
  allow_lost(epoch_old + 1, 1, 1);

  // first reset, and the writes while its marker waits
  wait_samples(512 * old_block + 256);
  fe_reset_short();
  issue_command(0, carrier_rate_of(-3000.0, fs_model), code_rate_of(CaChipRate, fs_model), 5000);
  req = '0;
  req.op = CommitAdd;
  req.channel = 6'(OwedLateChannel);
  req.start = 1'b1;
  req.target = 55'd1;
  req.cfg = make_cfg(0, 1, 32'h3ff, 32'(mgb_fe_ca_g2_init(sat_prn(0))));
  req.track = track_for(0, 1, 0.0, 0.0, 0.0);
  model.fill_lfsr(req);
  stage_commit(req);
  reg_write(RegCommit, {23'd0, 1'b1, 2'd0, 6'(OwedLateChannel)});
  item.kind = ReqCommit;
  item.epoch = epoch_old;
  item.post_block = old_block;
  item.commit = req;
  host_reqs.push_back(item);
  expect_true(fe_samples() < 512 + 256, $sformatf("%s: writes between the resets answered at sample %0d", what,
                                                  fe_samples()));

  // second reset, then STOP cleared
  wait_samples(512 + 256);
  fe_reset_short();
  repeat (FeFirstSampleEdge) @(posedge fe_clk);
  reg_write(RegCtrl, 32'h0);
  clear_at = fe_samples();
  note($sformatf("%s: STOP cleared at sample %0d of the newest count", what, clear_at));

  tries = 0;
  while (stream_epoch_now() < epoch_old + 2 && tries < 400) begin
    core_cycles(50);
    drain_ring(2);
    tries++;
  end
  expect_true(stream_epoch_now() == epoch_old + 2, $sformatf("%s: %0d restart events, expected 2", what,
                                                             stream_epoch_now() - epoch_old));
  check_channel_states(running, what);
  first_prepare(0);
  first_writes(epoch_old + 2, what);

  wait_samples(512 + 256);
  read_block_index(done);
  expect_true(done == 0, $sformatf("%s: BLOCK_INDEX %0d with block 1 of the newest count filling, expected 0",
                                   what, done));
  run_time(8 * 1024.0 * OwedFeHalfNs);
  check_sample_index(what);
  finish_stream();

  // every event since STOP, in order
  want = {event_token(EvCommitLate, OwedLateChannel, old_block, 0), event_token(EvBlockLost, 0, old_block, 0)};
  for (int k = 0; k < int'(OwedCommits); k++)
    want = {want, event_token(EvCommitCancelled, OwedCommitFirst + k, 0, FrontEndFlag)};
  for (int c = 0; c < int'(software); c++) want = {want, event_token(EvCommandCancelled, c, 0, FrontEndFlag)};
  want = {want, event_token(EvFrontEndRestart, 0, 0, FrontEndFlag, running, 1), event_token(EvBlockLost, 0, 1, 0),
          event_token(EvFrontEndRestart, 0, 0, FrontEndFlag, 0, 0)};
  for (int c = 0; c < int'(RestartChannels); c++) want = {want, event_token(EvCommitApplied, c, 0, 0)};
  seen = seen_event_text(from);
  note($sformatf("%s: events%s", what, seen));
  expect_true(seen == want, $sformatf("%s: events%s, expected%s", what, seen, want));

  read_counter(RegBlocksLost, lost_after);
  read_counter(RegFifoDrops, drops_after);
  read_counter(RegSlotBusy, busy_after);
  expect_true(lost_after == lost_before + 2, $sformatf("%s: BLOCKS_LOST grew by %0d, expected 2", what,
                                                       lost_after - lost_before));
  expect_true(drops_after == drops_before, $sformatf("%s: FIFO_DROPS went from %0d to %0d", what, drops_before,
                                                     drops_after));
  expect_true(busy_after == busy_before, $sformatf("%s: SLOT_BUSY went from %0d to %0d", what, busy_before,
                                                   busy_after));
  expect_true(irq_seen[IrqFrontEndRestart], $sformatf("%s: FE_RESTART interrupt not seen", what));
  expect_true(irq_seen[IrqChannelError], $sformatf("%s: CHANNEL_ERROR interrupt not seen", what));
  first_records(after_restarts(from, 2), what);
  expect_true(restarts_stepped == 2, $sformatf("%s: %0d restarts in the block stream, expected 2", what,
                                               restarts_stepped));
  if (hw) begin
    foreach (seen_dumps[k])
      if (seen_dumps[k].header.channel == OwedChannels - 1 && seen_dumps[k].beat1 / 512 == old_block &&
          seen_dumps[k].header.flags[DumpFlagInvalid])
        boundary_seen = 1'b1;
    expect_true(boundary_seen, $sformatf("%s: no invalid dump of channel %0d in block %0d, the case is not reached",
                                         what, OwedChannels - 1, old_block));
  end
endtask

task automatic test_fe_reset_owed();
  /*verilator no_inline_task*/
  owed_restarts(1'b0);
endtask

task automatic test_fe_reset_owed_hw();
  /*verilator no_inline_task*/
  owed_restarts(1'b1);
endtask

// ---------------------------------------------------------------- three merged restarts
// Four channels run with host commands pending and six commits far ahead. With
// STOP up after block s the four ring slots hold s + 1 to s + 4. The first
// reset comes in block s + 7, the second in block 3 of the next count and the
// third in block 2 of the count after, and no block of the two middle counts
// finds a free slot. The three markers merge into one restart, which must also
// cancel a command written after the first reset and the commits written after
// the first and the second. The abandoned counts hold blocks 0 to 3 and 0 to 2,
// so BLOCKS_LOST grows by seven more than the block-lost events. STOP is
// cleared early in block 2 of the newest count, after its first word has met
// a busy slot, and blocks 0 to 2 of that count are lost. Every lost block,
// abandoned ones included, met a busy slot. Commits for block 7 of the newest
// count must then start the channels again.
task automatic test_fe_reset_merge_three();
  /*verilator no_inline_task*/
  string what = "three merged restarts";
  longint unsigned done, stopped_at, target;
  longint unsigned lost_before, drops_before, busy_before, lost_after, drops_after, busy_after;
  int unsigned epoch_old, from, tries;
  int unsigned abandoned = 4 + 3;
  bit [63:0] running = (64'd1 << MergeChannels) - 1;
  string want, seen;

  owed_bring_up(1'b0, MergeChannels, MergeCommits);
  run_blocks(8);
  hold_service();
  epoch_old = stream_epoch_now();
  read_block_index(done);
  stop_after(done + 1, what, stopped_at);
  note($sformatf("%s: stopped after block %0d with the front end at sample %0d", what, stopped_at, fe_samples()));
  expect_true(fe_samples() < 512 * (stopped_at + 5),
              $sformatf("%s: front end at sample %0d, past block %0d, when STOP held", what, fe_samples(),
                        stopped_at + 4));

  core_cycles(500);
  drain_ring(2);
  from = seen_events.size();
  seen_meas.delete();
  service_irq();
  irq_seen = 0;
  read_counter(RegBlocksLost, lost_before);
  read_counter(RegFifoDrops, drops_before);
  read_counter(RegSlotBusy, busy_before);
  save_channel_states();
  allow_lost(epoch_old, stopped_at + 5, stopped_at + 7);
  allow_lost(epoch_old + 1, 0, 2);

  wait_samples(512 * (stopped_at + 7) + 256);
  fe_reset_short();
  issue_command(0, carrier_rate_of(-3000.0, fs_model), code_rate_of(CaChipRate, fs_model), 5000);
  commit_ca(OwedCommitFirst + MergeCommits, 0, sat_prn(0), 1000);
  wait_samples(512 * 3 + 256);
  fe_reset_short();
  commit_ca(OwedCommitFirst + MergeCommits + 1, 1, sat_prn(1), 1000);
  wait_samples(512 * 2 + 256);
  fe_reset_short();
  wait_samples(512 * 2 + 64);
  reg_write(RegCtrl, 32'h0);
  expect_true(fe_samples() < 512 * 2 + 200, $sformatf("%s: STOP cleared at sample %0d of block 2", what,
                                                      fe_samples()));

  tries = 0;
  while (stream_epoch_now() == epoch_old && tries < 400) begin
    core_cycles(50);
    drain_ring(2);
    tries++;
  end
  expect_true(stream_epoch_now() == epoch_old + 1, $sformatf("%s: no restart event", what));
  wait_samples(512 * 4 + 256);
  drain_ring(2);
  read_block_index(done);
  expect_true(done == 3, $sformatf("%s: BLOCK_INDEX %0d with block 4 of the newest count filling, expected 3", what,
                                   done));
  check_channel_states(running, what);
  read_counter(RegBlocksLost, lost_after);
  read_counter(RegFifoDrops, drops_after);
  read_counter(RegSlotBusy, busy_after);

  // The model takes the old count and the restart, then the newest count,
  // whose words are two front-end counts further on.
  drain_all();
  advance_model(0, sync_lag);
  compare_all();
  fe_epoch_base += 2;

  target = 7;
  for (int c = 0; c < int'(MergeChannels); c++) commit_ca(c, c, sat_prn(c), target);
  wait_channels_enabled(MergeChannels);
  run_blocks(10);
  finish_stream();

  want = "";
  for (longint unsigned b = stopped_at + 5; b <= stopped_at + 7; b++) want = {want, event_token(EvBlockLost, 0, b, 0)};
  for (int k = 0; k < int'(MergeCommits) + 2; k++)
    want = {want, event_token(EvCommitCancelled, OwedCommitFirst + k, 0, FrontEndFlag)};
  for (int c = 0; c < int'(MergeChannels); c++) want = {want, event_token(EvCommandCancelled, c, 0, FrontEndFlag)};
  want = {want, event_token(EvFrontEndRestart, 0, 0, FrontEndFlag, running, 1)};
  for (int b = 0; b <= 2; b++) want = {want, event_token(EvBlockLost, 0, b, 0)};
  for (int c = 0; c < int'(MergeChannels); c++) want = {want, event_token(EvCommitApplied, c, target, 0)};
  seen = seen_event_text(from);
  note($sformatf("%s: events%s", what, seen));
  expect_true(seen == want, $sformatf("%s: events%s, expected%s", what, seen, want));

  note($sformatf("%s: BLOCKS_LOST grew by %0d, SLOT_BUSY by %0d", what, lost_after - lost_before,
                 busy_after - busy_before));
  expect_true(lost_after == lost_before + 6 + abandoned,
              $sformatf("%s: BLOCKS_LOST grew by %0d, expected 6 block-lost events and %0d abandoned blocks", what,
                        lost_after - lost_before, abandoned));
  expect_true(busy_after == busy_before + 6 + abandoned,
              $sformatf("%s: SLOT_BUSY grew by %0d, expected %0d", what, busy_after - busy_before, 6 + abandoned));
  expect_true(drops_after == drops_before, $sformatf("%s: FIFO_DROPS went from %0d to %0d", what, drops_before,
                                                     drops_after));
  expect_true(irq_seen[IrqFrontEndRestart], $sformatf("%s: FE_RESTART interrupt not seen", what));
  expect_true(irq_seen[IrqChannelError], $sformatf("%s: CHANNEL_ERROR interrupt not seen", what));
  expect_true(irq_seen[IrqSlotBusy], $sformatf("%s: SLOT_BUSY interrupt not seen", what));
  expect_true(restarts_stepped == 1, $sformatf("%s: %0d restarts in the block stream, expected 1", what,
                                               restarts_stepped));
endtask

// ---------------------------------------------------------------- loop work pending at a restart
localparam int unsigned PendingCommandChannel = 5;
localparam int unsigned PendingToHardware = 1;
localparam int unsigned PendingToSoftware = 3;
localparam longint unsigned PendingRestartBlock = 4;

// fe_clk_i at 2.048 MHz, one sample an edge. A word then takes 1,875 core
// cycles, more than the 608 that the progress bound gives the visits of a
// block of six channels, so the visits of a block end before the next word
// reaches the core.
localparam real PendingFeHalfNs = 5.0 * OwedFeHalfNs;

typedef struct {
  int    code;
  int    channel;
  bit    sortable;
  string text;
} event_token_t;

// As seen_event_text, with every run of command cancels or loop-mode cancels
// of a restart put in ascending channel order. The interface orders the
// commit cancels of a restart by channel, but not these.
function automatic string restart_event_text(int unsigned from);
  event_token_t tokens[$];
  event_token_t run[$];
  string text = "";
  for (int unsigned k = from; k < seen_events.size(); k++) begin
    event_token_t t;
    t.code = int'(seen_events[k].beat2[7:0]);
    t.channel = int'(seen_events[k].header.channel);
    t.sortable = int'(seen_events[k].header.flags) == FrontEndFlag &&
                 (t.code == int'(EvCommandCancelled) || t.code == int'(EvLoopMode));
    t.text = event_token(t.code, seen_events[k].header.channel, seen_events[k].beat1, int'(seen_events[k].header.flags),
                         seen_events[k].beat3, seen_events[k].beat4);
    tokens.push_back(t);
  end
  for (int k = 0; k <= tokens.size(); k++) begin
    if (k < tokens.size() && tokens[k].sortable && (run.size() == 0 || run[0].code == tokens[k].code)) begin
      run.push_back(tokens[k]);
      continue;
    end
    for (int i = 1; i < run.size(); i++)
      for (int j = i; j > 0 && run[j - 1].channel > run[j].channel; j--) begin
        event_token_t swap = run[j];
        run[j] = run[j - 1];
        run[j - 1] = swap;
      end
    foreach (run[j]) text = {text, run[j].text};
    run.delete();
    if (k < tokens.size()) begin
      if (tokens[k].sortable) run.push_back(tokens[k]);
      else text = {text, tokens[k].text};
    end
  end
  return text.len() == 0 ? " none" : text;
endfunction

// Six channels run as in fe_reset_owed_hw, channels 2 to 5 in hardware loops,
// with host commands pending on 0 and 1, seven commits far ahead and the epoch
// schedule on, and then the front end slows to 2.048 MHz. Channel 5 dumps in
// block b, so a loop command with rates waits in its slot once b is done.
// Then channel 1 asks for hardware loops and channel 3 for software loops,
// and the front end is reset at sample 29 of block b + 1. By then the last
// word of b has reached the core and word 0 of b + 1 has not (interface,
// "Sample crossing latency"), so no block is lost and the marker comes right
// after the visits of b, with both changes still pending. The restart must clear the slot and cancel the changes, each
// channel keeping its mode and generation.
task automatic test_fe_reset_loop_pending();
  /*verilator no_inline_task*/
  string what = "restart with loop work pending";
  longint unsigned done, last, reset_at, reset_sample;
  longint unsigned lost_before, drops_before, lost_after, drops_after;
  int unsigned epoch_old, from, tries;
  bit [63:0] running = (64'd1 << OwedChannels) - 1;
  bit [31:0] status;
  bit loop_cancel, dump_seen;
  string want, seen, raw;

  owed_bring_up(1'b1, OwedChannels, OwedCommits);
  fe_half = PendingFeHalfNs;
  read_block_index(done);
  last = boundary_block(PendingCommandChannel, done + 4);
  expect_true(last != 0, $sformatf("%s: no code-period boundary of channel %0d found", what, PendingCommandChannel));
  while (last_block_done + 3 < last) run_blocks(1);
  hold_service();
  epoch_old = stream_epoch_now();
  read_block_index(done);
  expect_true(done < last, $sformatf("%s: BLOCK_INDEX %0d, past block %0d", what, done, last));
  drain_ring(2);
  from = seen_events.size();
  seen_meas.delete();
  service_irq();
  irq_seen = 0;
  read_counter(RegBlocksLost, lost_before);
  read_counter(RegFifoDrops, drops_before);
  save_channel_states();
  allow_lost(epoch_old, last, last + 1);

  // block b done, then the two changes
  tries = 0;
  do begin
    read_block_index(done);
    tries++;
  end while (done < last && tries < 50000);
  expect_true(done == last, $sformatf("%s: BLOCK_INDEX %0d while waiting for block %0d", what, done, last));
  note($sformatf("%s: BLOCK_INDEX reads %0d at sample %0d of block %0d after %0d reads", what, done,
                 fe_samples() % 512, fe_samples() / 512, tries));
  // The service is held, so the block stream learns the old count's last
  // block here rather than from a block-lost event.
  max_block_seen[epoch_old] = last;
  set_loop_mode(PendingToHardware, 1'b1);
  set_loop_mode(PendingToSoftware, 1'b0);

  // BLOCK_INDEX can move before the command of the block's last hardware-loop
  // dump is back, which takes up to the loop engine's 48 cycles.
  tries = 0;
  do begin
    reg_read(RegChanStatusBase + 16'(4 * PendingCommandChannel), status);
    tries++;
  end while (!status[ChanStatusCommandBit] && tries < 10);
  expect_true(status[ChanStatusCommandBit] && status[ChanStatusHwLoopBit],
              $sformatf("%s: CHAN_STATUS_%0d %08h after block %0d and %0d reads, expected a loop command pending",
                        what, PendingCommandChannel, status, last, tries));

  reset_at = 512 * (last + 1) + 29;
  expect_true(fe_samples() < reset_at, $sformatf("%s: writes answered at sample %0d, past %0d", what, fe_samples(),
                                                 reset_at));
  wait_samples(reset_at);
  reset_sample = fe_samples();
  fe_reset_short();
  note($sformatf("%s: block %0d done, front end reset at sample %0d of block %0d", what, last,
                 reset_sample % 512, reset_sample / 512));

  tries = 0;
  while (stream_epoch_now() == epoch_old && tries < 400) begin
    core_cycles(50);
    drain_ring(2);
    tries++;
  end
  expect_true(stream_epoch_now() == epoch_old + 1, $sformatf("%s: no restart event", what));
  check_channel_states(running, what);

  // Whether the restart reports the loop command it clears is left open, so
  // the model follows the engine there and the test prints which it was.
  loop_cancel = 1'b0;
  for (int unsigned k = from; k < seen_events.size(); k++)
    if (int'(seen_events[k].beat2[7:0]) == EvCommandCancelled && seen_events[k].header.channel == PendingCommandChannel)
      loop_cancel = 1'b1;
  model.set_option(OptRestartLoopCommandEvent, int'(loop_cancel));
  if (loop_cancel) note($sformatf("%s: the loop command of channel %0d cleared with a command cancel", what,
                                  PendingCommandChannel));
  else note($sformatf("%s: the loop command of channel %0d cleared without an event", what, PendingCommandChannel));

  first_prepare(0);
  first_writes(epoch_old + 1, what);

  // a hardware-loop start of the channel whose command was cleared, which a
  // command left in its slot would turn into a command cancel
  wait_samples(512 + 256);
  read_block_index(done);
  expect_true(done == 0, $sformatf("%s: BLOCK_INDEX %0d with block 1 of the new count filling, expected 0", what,
                                   done));
  commit_hw(PendingCommandChannel, PendingCommandChannel, sat_prn(PendingCommandChannel), PendingRestartBlock, 0.0,
            0.0, 1, ProfileTrack, 1'b1, 0.0);
  run_time(12 * 1024.0 * PendingFeHalfNs);
  check_sample_index(what);
  finish_stream();

  // every event since the changes, in order
  want = "";
  for (int k = 0; k < int'(OwedCommits); k++)
    want = {want, event_token(EvCommitCancelled, OwedCommitFirst + k, 0, FrontEndFlag)};
  for (int c = 0; c < int'(OwedSoftware); c++) want = {want, event_token(EvCommandCancelled, c, 0, FrontEndFlag)};
  if (loop_cancel) want = {want, event_token(EvCommandCancelled, PendingCommandChannel, 0, FrontEndFlag)};
  want = {want, event_token(EvLoopMode, PendingToHardware, 0, FrontEndFlag, 1),
          event_token(EvLoopMode, PendingToSoftware, 0, FrontEndFlag, 0),
          event_token(EvFrontEndRestart, 0, 0, FrontEndFlag, running, 1)};
  for (int c = 0; c < int'(RestartChannels); c++) want = {want, event_token(EvCommitApplied, c, 0, 0, 1)};
  want = {want, event_token(EvCommitApplied, PendingCommandChannel, PendingRestartBlock, 0, 1)};
  raw = seen_event_text(from);
  seen = restart_event_text(from);
  note($sformatf("%s: events%s", what, raw));
  expect_true(seen == want, $sformatf("%s: events%s, expected%s", what, seen, want));

  read_counter(RegBlocksLost, lost_after);
  read_counter(RegFifoDrops, drops_after);
  expect_true(lost_after == lost_before, $sformatf("%s: BLOCKS_LOST grew by %0d, expected 0", what,
                                                   lost_after - lost_before));
  expect_true(drops_after == drops_before, $sformatf("%s: FIFO_DROPS went from %0d to %0d", what, drops_before,
                                                     drops_after));
  expect_true(irq_seen[IrqFrontEndRestart], $sformatf("%s: FE_RESTART interrupt not seen", what));
  expect_true(irq_seen[IrqChannelError], $sformatf("%s: CHANNEL_ERROR interrupt not seen", what));
  first_records(after_restarts(from, 1), what);
  expect_true(restarts_stepped == 1, $sformatf("%s: %0d restarts in the block stream, expected 1", what,
                                               restarts_stepped));
  dump_seen = 1'b0;
  foreach (seen_dumps[k])
    if (seen_dumps[k].header.channel == PendingCommandChannel && seen_dumps[k].beat1 / 512 == last &&
        seen_dumps[k].header.flags == 0)
      dump_seen = 1'b1;
  expect_true(dump_seen, $sformatf("%s: no valid dump of channel %0d in block %0d, the case is not reached", what,
                                   PendingCommandChannel, last));
endtask
