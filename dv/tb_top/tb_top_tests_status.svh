// Tests of the commit-pending status bit and of front-end restarts in quick succession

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
  /*verilator no_inline_task*/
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
  /*verilator no_inline_task*/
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
  /*verilator no_inline_task*/
  longint unsigned done;
  int unsigned reads;
  int unsigned applied_before, late_before, cancelled_before;
  select_front_end(1'b1);
  add_ca_sats(4);
  bring_up(1'b1);

  // start commits of four channels for one block, the last one also polled over AXI
  read_block_index(done);
  for (int c = 0; c < 4; c++) pend_arm(c, 1'b1);
  for (int c = 0; c < 4; c++) commit_ca(c, c, 1 + 4 * c, done + 4, 0.0, 0.0, 0.0, 1);
  fork
    pend_poll(3, reads);
    wait_channels_enabled(4);
  join
  note($sformatf("%0d CHAN_STATUS reads while channel 3 was committed", reads));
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

// ---------------------------------------------------------------- restarts in quick succession
// The block-lost and restart events from index first of seen_events, in order
typedef struct {
  int              code;
  longint unsigned block;
} stream_event_t;

function automatic void block_events(int unsigned first, ref stream_event_t list[$]);
  list.delete();
  for (int unsigned k = first; k < seen_events.size(); k++) begin
    int code = int'(seen_events[k].beat2[7:0]);
    if (code == EvBlockLost || code == EvFrontEndRestart) list.push_back('{code, seen_events[k].beat1});
  end
endfunction

task automatic wait_samples(longint unsigned count);
  /*verilator no_inline_task*/
  while (fe_samples() < count) @(posedge fe_clk);
endtask

task automatic read_counter(bit [15:0] addr, output longint unsigned value);
  /*verilator no_inline_task*/
  bit [31:0] word;
  reg_read(addr, word);
  value = word;
endtask

// Two front-end resets while STOP holds the correlator, so the marker of the
// first still waits in the ingest when the second comes, and then two resets
// far enough apart that the first is handled. With STOP up and BLOCK_INDEX at
// s, the four ring slots hold blocks s + 1 to s + 4 and every later block
// finds its slot busy. The first reset comes in block s + 7 and the second in
// block 3 of the new count, so blocks 0 to 3 of that count are abandoned.
// STOP is cleared early in block 2 of the newest count, whose first word has
// met a busy slot.
task automatic test_fe_reset_merge();
  /*verilator no_inline_task*/
  longint unsigned stopped_at, lost_before, lost_after, busy_after;
  bit last_lost;
  bit [31:0] status;
  int unsigned tries = 0;
  int unsigned from;
  int unsigned restarts = 0;
  int unsigned lost_events = 0;
  int unsigned abandoned = 4;
  int unsigned segment = 0;
  longint unsigned expect_next;
  stream_event_t list[$];
  longint unsigned segment_lost[3][$];
  select_front_end(1'b1);
  bring_up(1'b1);
  // Directed: no channel runs, and the events are checked here
  model_started = 1'b0;
  run_time(5000.0);
  service_irq();
  irq_seen = 0;
  drain_all();
  from = seen_events.size();
  reg_write(RegBlocksLost, 32'h0);
  reg_write(RegSlotBusy, 32'h0);

  reg_write(RegCtrl, 32'h1);
  do begin
    reg_read(RegStatus, status);
    tries++;
  end while (!status[StatusStoppedBit] && tries < 1000);
  expect_true(status[StatusStoppedBit], "STATUS.STOPPED low under STOP");
  read_block_index(stopped_at);
  expect_true(fe_samples() < 512 * (stopped_at + 5),
              $sformatf("front end at sample %0d, past block %0d, when STOP held", fe_samples(), stopped_at + 4));
  wait_samples(512 * (stopped_at + 7) + 256);
  fe_reset(200.0);
  wait_samples(512 * 3 + 256);
  fe_reset(200.0);
  wait_samples(512 * 2 + 64);
  reg_write(RegCtrl, 32'h0);
  expect_true(fe_samples() < 512 * 2 + 200, $sformatf("STOP cleared at sample %0d of block 2", fe_samples()));
  run_time(40000.0);
  drain_all();

  // one restart; the old count lost from s + 5 to s + 7, the newest from 0
  block_events(from, list);
  foreach (list[k]) begin
    if (list[k].code == EvFrontEndRestart) begin
      restarts++;
      if (segment < 2) segment++;
    end else begin
      lost_events++;
      segment_lost[segment].push_back(list[k].block);
    end
  end
  expect_true(restarts == 1, $sformatf("%0d restart events for two merged resets, expected 1", restarts));
  expect_true(segment_lost[0].size() == 3 && segment_lost[0][0] == stopped_at + 5 &&
              segment_lost[0][2] == stopped_at + 7,
              $sformatf("%0d blocks lost before the restart, first %0d, expected %0d to %0d",
                        segment_lost[0].size(), segment_lost[0].size() > 0 ? segment_lost[0][0] : 0,
                        stopped_at + 5, stopped_at + 7));
  expect_true(segment_lost[1].size() >= 3 && segment_lost[1].size() <= 4,
              $sformatf("%0d blocks lost after the restart, expected blocks 0 to 2 and perhaps 3",
                        segment_lost[1].size()));
  for (int s = 0; s < 2; s++) begin
    for (int k = 0; k < segment_lost[s].size(); k++) begin
      expect_next = s == 0 ? stopped_at + 5 + longint'(k) : longint'(k);
      expect_true(segment_lost[s][k] == expect_next,
                  $sformatf("block-lost event %0d of segment %0d for block %0d, expected %0d", k, s,
                            segment_lost[s][k], expect_next));
    end
  end
  read_counter(RegBlocksLost, lost_after);
  read_counter(RegSlotBusy, busy_after);
  note($sformatf("stopped at %0d: %0d block-lost events, BLOCKS_LOST %0d, SLOT_BUSY %0d", stopped_at,
                 lost_events, lost_after, busy_after));
  expect_true(lost_after == lost_events + abandoned,
              $sformatf("BLOCKS_LOST %0d, expected %0d events plus %0d abandoned blocks", lost_after,
                        lost_events, abandoned));
  // every lost block but the first of each new count met a busy slot
  expect_true(busy_after >= lost_events + abandoned - 2 && busy_after <= lost_events + abandoned,
              $sformatf("SLOT_BUSY %0d for %0d lost blocks", busy_after, lost_events + abandoned));
  service_irq();
  expect_true(irq_seen[IrqFrontEndRestart], "FE_RESTART interrupt not seen");
  expect_counter(RegFifoDrops, "FIFO_DROPS", 1'b0);

  // Two resets 3.5 blocks apart with the correlator running: both handled
  from = seen_events.size();
  read_counter(RegBlocksLost, lost_before);
  fe_reset(200.0);
  wait_samples(512 * 3 + 256);
  fe_reset(200.0);
  wait_samples(512 * 4);
  run_time(20000.0);
  drain_all();
  block_events(from, list);
  restarts = 0;
  lost_events = 0;
  last_lost = 1'b0;
  foreach (list[k]) begin
    if (list[k].code == EvFrontEndRestart) begin
      restarts++;
    end else begin
      lost_events++;
      // between the restarts: block 0 or 0 and 1 after the crossing starts,
      // then block 3 that was being filled
      if (restarts == 1) begin
        expect_true(list[k].block <= 1 || list[k].block == 3,
                    $sformatf("block %0d lost between two handled restarts", list[k].block));
        if (list[k].block == 3) last_lost = 1'b1;
      end else if (restarts == 2) begin
        expect_true(list[k].block <= 1, $sformatf("block %0d lost after the second restart", list[k].block));
      end
    end
  end
  expect_true(restarts == 2, $sformatf("%0d restart events for two resets far apart, expected 2", restarts));
  expect_true(last_lost, "block 3, being filled at the second reset, not reported lost");
  read_counter(RegBlocksLost, lost_after);
  expect_true(lost_after - lost_before == lost_events,
              $sformatf("BLOCKS_LOST grew by %0d with %0d block-lost events", lost_after - lost_before,
                        lost_events));
  reg_read(RegCommitStatus, status);
  expect_true(status[7:0] == 0, "commit entries in use after the restarts");
endtask
