// Tests of the commit-pending status bit

// ---------------------------------------------------------------- commit-pending probe
// On every core cycle the probe reads the channel status that a CHAN_STATUS
// read taking its decode in that cycle would return. A watched channel goes
// through three phases: before its commit is taken (bit clear, old
// generation), pending (bit set, old generation) and done. An applied commit
// must leave pending in the cycle its generation advances, and a refused or
// cancelled one leaves with the generation unchanged, which must then stay.
typedef enum int {
  PendBefore,
  PendSet,
  PendApplied,
  PendDropped
} pend_phase_e;

bit              pend_watch[MaxChannels];
pend_phase_e     pend_phase[MaxChannels];
bit [7:0]        pend_generation[MaxChannels];
bit              pend_start[MaxChannels];
int unsigned     pend_cycles[MaxChannels];
int unsigned     pend_errors;

function automatic void pend_fail(int channel, string text);
  pend_errors++;
  if (pend_errors <= 10) fail($sformatf("channel %0d at core cycle %0d: %s", channel, core_cycle, text));
endfunction

always @(negedge clk) begin
  if (rst_n) begin
    for (int c = 0; c < MaxChannels; c++) begin
      mgb_chan_status_t st;
      bit [7:0] next_generation;
      if (!pend_watch[c]) continue;
      st = u_dut.chan_status[c];
      next_generation = pend_generation[c] + 8'd1;
      case (pend_phase[c])
        PendBefore: begin
          if (st.generation != pend_generation[c])
            pend_fail(c, "generation advanced before the commit was pending");
          else if (st.commit_pending) pend_phase[c] = PendSet;
        end
        PendSet: begin
          pend_cycles[c]++;
          if (st.commit_pending && st.generation == pend_generation[c]) begin
            // still pending
          end else if (!st.commit_pending && st.generation == next_generation) begin
            pend_phase[c] = PendApplied;
            if (st.enabled != pend_start[c])
              pend_fail(c, $sformatf("enabled %0b in the cycle the commit applied, expected %0b", st.enabled,
                                     pend_start[c]));
          end else if (!st.commit_pending && st.generation == pend_generation[c]) begin
            pend_phase[c] = PendDropped;
          end else begin
            pend_fail(c, $sformatf("commit pending %0b with generation %0d, taken at generation %0d",
                                   st.commit_pending, st.generation, pend_generation[c]));
          end
        end
        PendApplied: begin
          if (st.commit_pending || st.generation != next_generation)
            pend_fail(c, $sformatf("after the commit applied: pending %0b, generation %0d", st.commit_pending,
                                   st.generation));
        end
        default: begin
          if (st.commit_pending) pend_fail(c, "commit pending again after it cleared");
          else if (st.generation != pend_generation[c])
            pend_fail(c, "commit-pending cleared before the generation advanced");
        end
      endcase
    end
  end
end

function automatic void pend_arm(int channel, bit start);
  mgb_chan_status_t st = u_dut.chan_status[channel];
  pend_generation[channel] = st.generation;
  pend_start[channel] = start;
  pend_phase[channel] = PendBefore;
  pend_cycles[channel] = 0;
  pend_watch[channel] = 1'b1;
endfunction

function automatic void pend_expect(int channel, pend_phase_e phase, string what);
  pend_watch[channel] = 1'b0;
  expect_true(pend_phase[channel] == phase,
              $sformatf("%s of channel %0d ended in phase %s, expected %s", what, channel,
                        pend_phase[channel].name(), phase.name()));
  note($sformatf("%s of channel %0d: commit pending for %0d cycles, %s", what, channel, pend_cycles[channel],
                 pend_phase[channel].name()));
endfunction

// Back-to-back CHAN_STATUS reads through the slave while a commit waits: once
// a read shows the commit pending, every later read shows it pending or
// applied with the next generation
task automatic pend_poll(int channel, output int unsigned reads);
  bit [31:0] value;
  bit seen = 1'b0;
  bit [7:0] generation = pend_generation[channel];
  reads = 0;
  while (pend_watch[channel] && (pend_phase[channel] == PendBefore || pend_phase[channel] == PendSet) &&
         reads < 20000) begin
    reg_read(RegChanStatusBase + 16'(4 * channel), value);
    reads++;
    if (value[ChanStatusCommitBit]) begin
      seen = 1'b1;
      if (value[ChanStatusGenerationShift+:8] != generation)
        fail($sformatf("CHAN_STATUS_%0d %08h: pending with a new generation", channel, value));
    end else if (seen && value[ChanStatusGenerationShift+:8] != generation + 8'd1) begin
      fail($sformatf("CHAN_STATUS_%0d %08h: neither pending nor applied", channel, value));
    end
  end
  expect_true(seen, $sformatf("no CHAN_STATUS_%0d read saw the commit pending", channel));
endtask

function automatic int unsigned event_count(int code);
  int unsigned n = 0;
  foreach (seen_events[k]) if (int'(seen_events[k].beat2[7:0]) == code) n++;
  return n;
endfunction

// A late commit, reported at the visit of the block after s while STOP holds
task automatic commit_late_under_stop(int channel, int sat, int prn);
  longint unsigned stopped_at;
  bit [31:0] status;
  int unsigned tries = 0;
  mgb_commit_req_t req;
  host_req_t item;
  reg_write(RegCtrl, 32'h1);
  do begin
    reg_read(RegStatus, status);
    tries++;
  end while (!status[StatusStoppedBit] && tries < 1000);
  expect_true(status[StatusStoppedBit], "STATUS.STOPPED low under STOP");
  read_block_index(stopped_at);
  req = '0;
  req.op = CommitAdd;
  req.channel = 6'(channel);
  req.start = 1'b1;
  req.target = 55'(stopped_at);
  req.cfg = make_cfg(0, 1, 32'h3ff, 32'(mgb_fe_ca_g2_init(prn)));
  req.track = track_for(sat, stopped_at, 0.0, 0.0, 0.0);
  model.fill_lfsr(req);
  stage_commit(req);
  pend_arm(channel, 1'b1);
  reg_write(RegCommit, {23'd0, req.start, 2'd0, req.channel});
  // the visit of stopped_at + 1 refuses it, so the model takes it before that block
  item.kind = ReqCommit;
  item.epoch = stream_epoch_now();
  item.post_block = stopped_at + 1;
  item.commit = req;
  host_reqs.push_back(item);
  expect_true(fe_samples() < 512 * (stopped_at + 4), "STOP held past the ring slots");
  reg_write(RegCtrl, 32'h0);
endtask

task automatic test_host_commit_pending();
  longint unsigned done;
  int unsigned reads;
  int unsigned applied_before, late_before, cancelled_before;
  select_front_end(1'b1);
  add_ca_sats(4);
  bring_up(1'b1);

  // start commits of four channels for one block, channel 0 also polled over AXI
  read_block_index(done);
  for (int c = 0; c < 4; c++) pend_arm(c, 1'b1);
  for (int c = 0; c < 4; c++) commit_ca(c, c, 1 + 4 * c, done + 4, 0.0, 0.0, 0.0, 1);
  fork
    pend_poll(0, reads);
    wait_channels_enabled(4);
  join
  note($sformatf("%0d CHAN_STATUS reads while channel 0 was committed", reads));
  for (int c = 0; c < 4; c++) pend_expect(c, PendApplied, "start commit");
  run_blocks(6);

  // a reprogram of a running channel and a stop commit on the same block
  read_block_index(done);
  pend_arm(1, 1'b1);
  pend_arm(2, 1'b0);
  commit_ca(1, 1, 5, done + 4, 0.0, 0.0, 0.0, 2);
  commit_ca(2, 2, 9, done + 4, 0.0, 0.0, 0.0, 1, 1'b0);
  fork
    pend_poll(2, reads);
    run_blocks(8);
  join
  pend_expect(1, PendApplied, "reprogram commit");
  pend_expect(2, PendApplied, "stop commit");

  // a late commit: pending until the visit refuses it
  late_before = event_count(EvCommitLate);
  commit_late_under_stop(3, 3, 13);
  run_blocks(6);
  pend_expect(3, PendDropped, "late commit");
  expect_true(event_count(EvCommitLate) == late_before + 1, "late commit not reported");

  // a cancelled commit: pending until the cancel is taken
  cancelled_before = event_count(EvCommitCancelled);
  read_block_index(done);
  pend_arm(2, 1'b1);
  commit_ca(2, 2, 9, done + 40, 0.0, 0.0, 0.0, 1);
  core_cycles(300);
  expect_true(pend_phase[2] == PendSet, "commit of channel 2 not pending before its cancel");
  cancel_commit(2);
  core_cycles(20);
  pend_expect(2, PendDropped, "cancelled commit");
  run_blocks(6);
  expect_true(event_count(EvCommitCancelled) == cancelled_before + 1, "cancelled commit not reported");

  // a start commit of the stopped channel again
  read_block_index(done);
  applied_before = event_count(EvCommitApplied);
  pend_arm(2, 1'b1);
  commit_ca(2, 2, 9, done + 4, 0.0, 0.0, 0.0, 1);
  run_blocks(8);
  pend_expect(2, PendApplied, "restart commit");
  expect_true(event_count(EvCommitApplied) == applied_before + 1, "restart commit not reported");
  expect_true(pend_errors == 0, $sformatf("%0d commit-pending errors", pend_errors));
  finish_stream();
endtask
