// Block 0 after front-end restarts, power-up and overlapping resets

localparam int unsigned RestartChannels = 3;
localparam longint unsigned RestartEpochOffset = 300;
localparam int unsigned RestartEpochPeriod = 1101;
localparam int MeasLostFlagBit = 1;

// A front end that presents one sample every three core cycles
localparam real TripleFeHalfNs = 3.0 * CoreHalfNs;

// ---------------------------------------------------------------- host writes aimed at the first block
// Commits and the epoch schedule for the first block that a count processes
// (block 0, unless the core came out of reset after the front end). The
// model takes them before that block of stream epoch epoch, because the
// engine must have accepted them before it read the block's pending entries.
mgb_commit_req_t first_req[RestartChannels];
longint unsigned first_block;

// Tracks from the front-end truth at the first sample of the block. Before
// sample 0 is taken they are made while the front end is still in reset,
// where the plant already knows which sample comes first.
function automatic void first_prepare(longint unsigned block);
  first_block = block;
  for (int c = 0; c < RestartChannels; c++) begin
    first_req[c] = '0;
    first_req[c].op = CommitAdd;
    first_req[c].channel = 6'(c);
    first_req[c].start = 1'b1;
    first_req[c].target = 55'(block);
    first_req[c].cfg = make_cfg(0, 1, 32'h3ff, 32'(mgb_fe_ca_g2_init(1 + 4 * c)));
    first_req[c].track = track_for(c, block, 0.0, 0.0, 0.0);
    model.fill_lfsr(first_req[c]);
  end
endfunction

task automatic first_commit(int channel, int unsigned epoch);
  /*verilator no_inline_task*/
  host_req_t item;
  stage_commit(first_req[channel]);
  reg_write(RegCommit, {23'd0, 1'b1, 2'd0, 6'(channel)});
  item.kind = ReqCommit;
  item.epoch = epoch;
  item.post_block = first_block;
  item.commit = first_req[channel];
  host_reqs.push_back(item);
endtask

task automatic first_epochs(int unsigned epoch);
  /*verilator no_inline_task*/
  host_req_t item;
  longint unsigned start = 512 * first_block + RestartEpochOffset;
  reg_write(RegEpochStartLo, start[31:0]);
  reg_write(RegEpochStartHi, start[63:32]);
  reg_write(RegEpochPeriod, RestartEpochPeriod);
  reg_write(RegEpochCtrl, 32'h1);
  item.kind = ReqEpoch;
  item.epoch = epoch;
  item.post_block = first_block;
  item.epoch_enable = 1'b1;
  item.epoch_start = start;
  item.epoch_period = RestartEpochPeriod;
  host_reqs.push_back(item);
endtask

// Every write must be answered while the first block still fills, with a
// word to spare, or the case is not reached.
task automatic first_writes(int unsigned epoch, string what);
  /*verilator no_inline_task*/
  longint unsigned answered;
  for (int c = 0; c < RestartChannels; c++) first_commit(c, epoch);
  first_epochs(epoch);
  answered = fe_samples();
  note($sformatf("%s: commits and epoch schedule for block %0d answered at sample %0d", what, first_block,
                 answered));
  expect_true(answered + 8 < 512 * (first_block + 1),
              $sformatf("%s: writes answered at sample %0d, after block %0d was complete", what, answered,
                        first_block));
endtask

// ---------------------------------------------------------------- checks of a new count
// The records of the first block: one commit applied there per channel, no
// late commit, and a measurement of every channel on the epoch, not lost.
function automatic void first_records(int unsigned from, string what);
  int unsigned applied = 0;
  int unsigned late = 0;
  int unsigned measured = 0;
  longint unsigned epoch_sample = 512 * first_block + RestartEpochOffset;
  for (int unsigned k = from; k < seen_events.size(); k++) begin
    int code = int'(seen_events[k].beat2[7:0]);
    if (code == EvCommitApplied && seen_events[k].beat1 == first_block &&
        seen_events[k].header.channel < RestartChannels)
      applied++;
    if (code == EvCommitLate) begin
      late++;
      fail($sformatf("%s: commit of channel %0d refused late at block %0d", what, seen_events[k].header.channel,
                     seen_events[k].beat1));
    end
  end
  foreach (seen_meas[k])
    if (seen_meas[k].beat1 == epoch_sample && seen_meas[k].header.channel < RestartChannels) begin
      measured++;
      expect_true(!seen_meas[k].header.flags[MeasLostFlagBit],
                  $sformatf("%s: measurement of channel %0d at sample %0d flagged lost", what,
                            seen_meas[k].header.channel, epoch_sample));
    end
  note($sformatf("%s: %0d commits applied at block %0d, %0d refused late, %0d measurements at sample %0d", what,
                 applied, first_block, late, measured, epoch_sample));
  expect_true(applied == RestartChannels, $sformatf("%s: %0d commits applied at block %0d, expected %0d", what,
                                                   applied, first_block, RestartChannels));
  expect_true(measured == RestartChannels, $sformatf("%s: %0d measurements at sample %0d, expected %0d", what,
                                                    measured, epoch_sample, RestartChannels));
endfunction

// Block-lost and restart events from index from on, in order
function automatic string block_event_text(int unsigned from, output int unsigned lost, output int unsigned restarts);
  string text = "";
  lost = 0;
  restarts = 0;
  for (int unsigned k = from; k < seen_events.size(); k++) begin
    int code = int'(seen_events[k].beat2[7:0]);
    if (code == EvBlockLost) begin
      lost++;
      text = {text, $sformatf(" lost %0d", seen_events[k].beat1)};
    end else if (code == EvFrontEndRestart) begin
      restarts++;
      text = {text, " restart"};
    end
  end
  return text.len() == 0 ? " none" : text;
endfunction

// A front-end restart seen from events index from on: at most one block-lost
// event before the restart event, none after it, and BLOCKS_LOST grown by
// exactly those events. The old count loses the block of the last word that
// reached the core, unless that word completed its block (specification,
// "Front-end reset"), which a reset in the first words of a block can meet.
task automatic check_restart_losses(int unsigned from, longint unsigned lost_before, string what);
  /*verilator no_inline_task*/
  int unsigned old_lost = 0;
  int unsigned new_lost = 0;
  int unsigned restarts = 0;
  int unsigned all_lost, all_restarts;
  longint unsigned lost_after;
  string text;
  for (int unsigned k = from; k < seen_events.size(); k++) begin
    int code = int'(seen_events[k].beat2[7:0]);
    if (code == EvFrontEndRestart) restarts++;
    else if (code == EvBlockLost && restarts == 0) old_lost++;
    else if (code == EvBlockLost) new_lost++;
  end
  text = block_event_text(from, all_lost, all_restarts);
  read_counter(RegBlocksLost, lost_after);
  note($sformatf("%s: block events%s, BLOCKS_LOST grew by %0d", what, text, lost_after - lost_before));
  expect_true(restarts == 1 && old_lost <= 1 && new_lost == 0,
              $sformatf("%s: block events%s, expected at most one lost block of the old count, then the restart",
                        what, text));
  expect_true(lost_after == lost_before + old_lost,
              $sformatf("%s: BLOCKS_LOST grew by %0d with %0d block-lost events", what, lost_after - lost_before,
                        old_lost));
endtask

task automatic check_sample_index(string what);
  /*verilator no_inline_task*/
  longint unsigned first, index, last;
  first = fe_samples();
  read_sample_index(index);
  last = fe_samples();
  expect_true(index <= last && index + 64 >= first,
              $sformatf("%s: SAMPLE_INDEX %0d with the front end at sample %0d to %0d", what, index, first, last));
endtask

// ---------------------------------------------------------------- front-end restart at nominal rates
// Stops the service between two of its rounds, so that no register access is
// in flight and the test alone reads the event ring
task automatic hold_service();
  /*verilator no_inline_task*/
  run_time(1000.0);
  service_on = 1'b0;
endtask

// fe_rst_ni low for three fe_clk_i cycles at sample offset of a block, with
// samples from the first edge that may take one
task automatic restart_at_block0(int round, int unsigned offset);
  /*verilator no_inline_task*/
  longint unsigned lost_before, drops_before, lost_after, drops_after, old_block, target, done;
  int unsigned epoch_old, from, lost, restarts, tries;
  realtime first_edge;
  real phase;
  string what = $sformatf("restart %0d", round);
  string text;

  hold_service();
  drain_ring(2);
  read_counter(RegBlocksLost, lost_before);
  read_counter(RegFifoDrops, drops_before);
  epoch_old = stream_epoch_now();
  target = 512 * (fe_samples() / 512 + 1) + offset;
  wait_samples(target);
  old_block = fe_samples() / 512;
  allow_lost(epoch_old, old_block, old_block);
  from = seen_events.size();
  seen_meas.delete();

  @(negedge fe_clk);
  fe_rst_n = 1'b0;
  repeat (3) @(negedge fe_clk);
  #(0.7 * real'(round));
  fe_rst_n = 1'b1;
  repeat (FeFirstSampleEdge) @(posedge fe_clk);
  first_edge = $realtime;
  phase = (first_edge - CoreHalfNs) - 2.0 * CoreHalfNs * $floor((first_edge - CoreHalfNs) / (2.0 * CoreHalfNs));
  wait_samples(1);
  note($sformatf("%s at sample %0d of block %0d, first sample edge %0.3f ns after a core rising edge", what,
                 offset, old_block, phase));

  // Commits written before the restart is handled are cancelled by it, and
  // its event comes after that handling.
  tries = 0;
  while (stream_epoch_now() == epoch_old && tries < 400) begin
    core_cycles(50);
    drain_ring(2);
    tries++;
  end
  expect_true(stream_epoch_now() == epoch_old + 1, $sformatf("%s: no restart event", what));
  first_prepare(0);
  first_writes(epoch_old + 1, what);

  // BLOCK_INDEX names the old count's last block until block 0 of the new
  // count is done, and the service would file that under the new count. So
  // the service waits until block 0 is done and block 1 still fills.
  wait_samples(512 + 256);
  read_block_index(done);
  expect_true(done == 0, $sformatf("%s: BLOCK_INDEX %0d with block 1 of the new count filling, expected 0", what,
                                   done));
  run_time(8 * 12500.0);
  check_sample_index(what);
  text = block_event_text(from, lost, restarts);
  note($sformatf("%s: block events%s", what, text));
  expect_true(text == $sformatf(" lost %0d restart", old_block),
              $sformatf("%s: block events%s, expected lost %0d restart", what, text, old_block));
  read_counter(RegBlocksLost, lost_after);
  read_counter(RegFifoDrops, drops_after);
  expect_true(lost_after == lost_before + 1, $sformatf("%s: BLOCKS_LOST grew by %0d, expected 1", what,
                                                       lost_after - lost_before));
  expect_true(drops_after == drops_before, $sformatf("%s: FIFO_DROPS went from %0d to %0d", what, drops_before,
                                                     drops_after));
  first_records(from, what);
endtask

// Eight front-end resets alone at 40.96 Msps and 480 MHz, each in the middle
// of a block and with channels running. After each, three start commits and
// an epoch for block 0 of the new count, written once the restart event is in
// memory.
task automatic test_fe_restart_block0();
  /*verilator no_inline_task*/
  int unsigned rounds = 8;
  select_front_end(1'b0);
  add_ca_sats(RestartChannels);
  bring_up(1'b0);
  start_channels(RestartChannels);
  run_blocks(4);
  for (int r = 0; r < rounds; r++) restart_at_block0(r, 130 + 37 * r);
  finish_stream();
  expect_true(restarts_stepped == rounds, $sformatf("%0d restarts in the block stream, expected %0d",
                                                    restarts_stepped, rounds));
endtask

// ---------------------------------------------------------------- both resets
// Both resets asserted (already, at power-up), then released in the given
// order. A front-end reset that overlaps a core reset is not reported. With
// the core released first, three core cycles ahead of the front end (at its
// next falling edge), block 0 is the first block processed. With the front
// end released first, the core follows inside block 1, so the first word 0
// that it sees is that of block 2, and the words before it are discarded
// without a report.
task automatic both_resets(bit core_first, bit assert_now, string what);
  /*verilator no_inline_task*/
  if (assert_now) begin
    rst_n = 1'b0;
    fe_rst_n = 1'b0;
    #(200.0);
  end
  restart_checker();
  model.set_signal(0, ca_signal());
  @(negedge clk);
  if (core_first) begin
    first_prepare(0);
    rst_n = 1'b1;
    repeat (3) @(negedge clk);
    @(negedge fe_clk);
    fe_rst_n = 1'b1;
  end else begin
    @(negedge fe_clk);
    fe_rst_n = 1'b1;
    wait_samples(512 + 200);
    first_prepare(2);
    @(negedge clk);
    rst_n = 1'b1;
  end

  model_started = 1'b1;
  model_epoch = events_epoch;
  fe_epoch_base = fe_epoch - model_epoch;
  model_next = first_block;
  last_block_done = first_block;
  max_block_seen[events_epoch] = first_block;

  set_signal(0, ca_signal());
  first_writes(model_epoch, what);
  for (int r = 0; r < NumRings; r++) if (ring_size_of[r] != 0) setup_ring(r, ring_size_of[r]);
  expect_true(fe_samples() + 8 < 512 * (first_block + 1),
              $sformatf("%s: rings enabled at sample %0d, after block %0d was complete", what, fe_samples(),
                        first_block));
  reg_write(RegIrqEnable, 32'h7fff_ffff);
endtask

// No block lost or reported and no word counted as dropped since the core
// reset. Words that a core still in reset never sees are discarded without
// a count.
task automatic check_no_loss(int unsigned from, string what);
  /*verilator no_inline_task*/
  int unsigned lost, restarts;
  string text;
  longint unsigned value;
  text = block_event_text(from, lost, restarts);
  note($sformatf("%s: block events%s", what, text));
  expect_true(lost == 0 && restarts == 0, $sformatf("%s: block events%s, expected none", what, text));
  read_counter(RegBlocksLost, value);
  expect_true(value == 0, $sformatf("%s: BLOCKS_LOST %0d, expected 0", what, value));
  read_counter(RegFifoDrops, value);
  expect_true(value == 0, $sformatf("%s: FIFO_DROPS %0d, expected 0", what, value));
  check_sample_index(what);
endtask

// Power-up: the core released first and the front end three core cycles
// later, one sample every three core cycles, three start commits and an
// epoch for block 0 written at once
task automatic test_power_up_block0();
  /*verilator no_inline_task*/
  select_front_end(1'b1);
  fe_half = TripleFeHalfNs;
  add_ca_sats(RestartChannels);
  core_cycles(20);
  both_resets(1'b1, 1'b0, "power-up");
  run_time(40 * 512 * 2.0 * TripleFeHalfNs);
  check_no_loss(0, "power-up");
  first_records(0, "power-up");
  finish_stream();
endtask

// Both resets in mid-traffic, the core released first and then the front
// end first, each followed by commits and an epoch for the first block
task automatic test_reset_overlap_block0();
  /*verilator no_inline_task*/
  int unsigned from;
  select_front_end(1'b1);
  add_ca_sats(RestartChannels);
  bring_up(1'b1);
  fe_half = TripleFeHalfNs;
  start_channels(RestartChannels);
  run_blocks(8);

  for (int order = 0; order < 2; order++) begin
    string what = order == 0 ? "overlapping resets, core released first" :
                               "overlapping resets, front end released first";
    hold_service();
    from = seen_events.size();
    seen_meas.delete();
    both_resets(order == 0, 1'b1, what);
    run_time(40 * 512 * 2.0 * TripleFeHalfNs);
    check_no_loss(from, what);
    first_records(from, what);
  end
  finish_stream();
endtask
