// Record checker and block-stream tracking against the reference model

// ---------------------------------------------------------------- block stream
// The model takes one block at a time. A test that drops words itself names
// the blocks that must be lost, and the model steps those lost whatever the
// engine reports. Elsewhere a lost block comes from the engine's block-lost
// events and must fall in a window that the test opened because it disturbed
// the sample path.
bit              model_started;
int unsigned     model_epoch;
int unsigned     events_epoch;
int unsigned     fe_epoch_base;
longint unsigned model_next;
bit              lost_set[longint unsigned];
longint unsigned restart_last_block[int unsigned];
longint unsigned max_block_seen[int unsigned];
int unsigned     blocks_stepped;
int unsigned     blocks_lost;
int unsigned     lost_unexpected;
int unsigned     restarts_stepped;
int unsigned     sync_lag = 2;
bit              sync_events = 1'b1;

typedef struct {
  int unsigned     epoch;
  longint unsigned first;
  longint unsigned last;
  bit              must;
} lost_window_t;
lost_window_t lost_windows[$];

// Blocks that must be stepped ready with all their words; set to 1 when they are
bit ready_watch[longint unsigned];

// command-applied events by channel and block, for next-visit commands
bit command_applied_at[longint unsigned];

function automatic longint unsigned block_key(int unsigned epoch, longint unsigned block);
  return (longint'(epoch) << 56) | block;
endfunction

function automatic int unsigned stream_epoch_now();
  return events_epoch;
endfunction

function automatic void allow_lost(int unsigned epoch, longint unsigned first, longint unsigned last);
  lost_windows.push_back('{epoch, first, last, 1'b0});
endfunction

// The test dropped words of every block in the window, so the model steps
// them lost whatever the engine reports
function automatic void expect_lost(int unsigned epoch, longint unsigned first, longint unsigned last);
  lost_windows.push_back('{epoch, first, last, 1'b1});
endfunction

function automatic bit lost_allowed(int unsigned epoch, longint unsigned block);
  foreach (lost_windows[k])
    if (lost_windows[k].epoch == epoch && block >= lost_windows[k].first && block <= lost_windows[k].last)
      return 1'b1;
  return 1'b0;
endfunction

function automatic bit lost_required(int unsigned epoch, longint unsigned block);
  foreach (lost_windows[k])
    if (lost_windows[k].must && lost_windows[k].epoch == epoch && block >= lost_windows[k].first &&
        block <= lost_windows[k].last)
      return 1'b1;
  return 1'b0;
endfunction

function automatic void note_event(mgb_record_t rec);
  int code = int'(rec.beat2[7:0]);
  longint unsigned block = rec.beat1;
  case (code)
    EvBlockLost: begin
      lost_set[block_key(events_epoch, block)] = 1'b1;
      if (!max_block_seen.exists(events_epoch) || block > max_block_seen[events_epoch])
        max_block_seen[events_epoch] = block;
    end
    EvFrontEndRestart: begin
      restart_last_block[events_epoch] = max_block_seen.exists(events_epoch) ?
          max_block_seen[events_epoch] : 0;
      events_epoch++;
    end
    EvCommandApplied: command_applied_at[block_key(rec.header.channel, block)] = 1'b1;
    default: ;
  endcase
endfunction

// Starts the model at a block the engine has not reached yet
task automatic start_stream();
  /*verilator no_inline_task*/
  longint unsigned first;
  longint unsigned now;
  bit [31:0] status;
  int unsigned tries = 0;
  read_block_index(first);
  do begin
    core_cycles(500);
    read_block_index(now);
    tries++;
  end while (now == first && tries < 400);
  if (now == first) fail("BLOCK_INDEX does not advance");
  reg_read(RegStatus, status);
  expect_true(status[StatusFeRunningBit], "STATUS.FE_RUNNING low with the front end running");
  model_started = 1'b1;
  model_epoch = events_epoch;
  fe_epoch_base = fe_epoch - model_epoch;
  model_next = now + 2;
  last_block_done = now;
  max_block_seen[events_epoch] = now;
  note($sformatf("model starts at block %0d", model_next));
endtask

task automatic post_requests(longint unsigned block);
  /*verilator no_inline_task*/
  host_req_t keep[$];
  foreach (host_reqs[k]) begin
    host_req_t item = host_reqs[k];
    bit due = item.epoch < model_epoch || (item.epoch == model_epoch && item.post_block <= block);
    if (item.kind == ReqNextVisit && due)
      due = command_applied_at.exists(block_key(item.command.channel, block));
    if (!due) begin
      keep.push_back(item);
      continue;
    end
    if (item.epoch < model_epoch) continue;
    case (item.kind)
      ReqCommit: begin
        int status = model.commit(item.commit);
        if (status != CommitOk)
          fail($sformatf("model refuses commit of channel %0d (status %0d) that the engine took",
                         item.commit.channel, status));
      end
      ReqCancel: void'(model.commit(item.commit));
      ReqCommand, ReqNextVisit: begin
        int status = model.command(item.command);
        if (status != CommandOk)
          fail($sformatf("model refuses command of channel %0d (status %0d) that the engine took",
                         item.command.channel, status));
      end
      ReqEpoch: model.epoch_schedule(item.epoch_enable, item.epoch_start, item.epoch_period);
      default: ;
    endcase
  end
  host_reqs = keep;
endtask

task automatic step_block(longint unsigned block);
  /*verilator no_inline_task*/
  longint unsigned key = block_key(model_epoch, block);
  mgb_block_t blk;
  mgb_block_tag_t tag;
  string text;
  post_requests(block);
  post_host_commands(block);
  post_loop_modes(block);
  blk = '0;
  blk.block = 55'(block);
  if (lost_set.exists(key) || lost_required(model_epoch, block)) begin
    blk.kind = BlockLost;
    blocks_lost++;
    if (!lost_set.exists(key))
      fail($sformatf("block %0d not reported lost although words of it were dropped", block));
    else if (!lost_allowed(model_epoch, block)) begin
      lost_unexpected++;
      fail($sformatf("block %0d lost with no disturbance of the sample path", block));
    end
    lost_set.delete(key);
  end else begin
    bit complete = 1'b1;
    blk.kind = BlockReady;
    for (int g = 0; g < 64; g++) begin
      longint unsigned wk = word_key(fe_epoch_base + model_epoch, 64 * block + g);
      if (!word_store.exists(wk)) begin
        fail($sformatf("block %0d processed but word %0d was never delivered", block, g));
        complete = 1'b0;
        break;
      end
      model.put_word(64 * block + g, word_store[wk]);
    end
    if (complete && ready_watch.exists(key)) ready_watch[key] = 1'b1;
  end
  for (int g = 0; g < 64; g++) word_store.delete(word_key(fe_epoch_base + model_epoch, 64 * block + g));
  tag = model.block(blk);
  blocks_stepped++;
  text = model.warnings();
  if (text.len() > 0) fail($sformatf("model at block %0d: %s", block, text));
endtask

task automatic advance_model(longint unsigned done, int unsigned lag);
  /*verilator no_inline_task*/
  longint unsigned target;
  bit restarted = 1'b0;
  if (!model_started) return;
  while (model_epoch < events_epoch) begin
    longint unsigned last = restart_last_block[model_epoch];
    mgb_block_t blk;
    mgb_block_tag_t tag;
    while (model_next <= last) begin
      step_block(model_next);
      model_next++;
    end
    post_requests(model_next);
    post_restart_loop_modes(model_epoch, model_next);
    blk = '0;
    blk.kind = BlockRestart;
    tag = model.block(blk);
    model_epoch++;
    restarts_stepped++;
    model_next = 0;
    restarted = 1'b1;
  end
  if (restarted) return;
  if (done < lag) return;
  target = done - lag;
  if (fe_epoch_base + model_epoch == fe_epoch) begin
    longint unsigned complete = words_taken / 64;
    if (complete == 0) return;
    if (target > complete - 1) target = complete - 1;
  end
  while (model_next <= target) begin
    step_block(model_next);
    model_next++;
  end
endtask

// ---------------------------------------------------------------- record matching
int unsigned matched[NumRings];
int unsigned model_dropped[NumRings];

function automatic string show(mgb_record_t rec);
  return $sformatf("%016h %016h %016h %016h %016h %016h %016h %016h", rec[63:0], rec.beat1, rec.beat2,
                   rec.beat3, rec.beat4, rec.beat5, rec.beat6, rec.beat7);
endfunction

function automatic bit same_key(int r, mgb_record_t a, mgb_record_t b);
  if (a.header.channel != b.header.channel) return 1'b0;
  if (r == 2 && a.beat2[7:0] != b.beat2[7:0]) return 1'b0;
  return 1'b1;
endfunction

function automatic mgb_record_t strip(mgb_record_t rec);
  rec.header.sequence_number = '0;
  return rec;
endfunction

// Records are compared per channel (and per event code) in order; records of
// different channels may interleave in any order.
function automatic bit match_one(int r, mgb_record_t rec);
  int n = model.pending(mgb_ring_e'(r));
  mgb_expect_t item;
  mgb_record_t want;
  for (int k = 0; k < n; k++) begin
    void'(model.peek(mgb_ring_e'(r), k, item));
    if (!same_key(r, item.record, rec)) continue;
    want = strip(item.record);
    if (allow_sequence_gaps && want != strip(rec)) begin
      model_dropped[r]++;
      void'(model.remove(mgb_ring_e'(r), k));
      k--;
      n--;
      continue;
    end
    if (want != strip(rec)) begin
      fail($sformatf("ring %0d record differs from the model\n  engine %s\n  model  %s", r,
                     show(strip(rec)), show(want)));
    end
    void'(model.remove(mgb_ring_e'(r), k));
    matched[r]++;
    return 1'b1;
  end
  return 1'b0;
endfunction

function automatic void compare_all();
  for (int r = 0; r < NumRings; r++) begin
    while (dut_records[r].size() > 0) begin
      if (!match_one(r, dut_records[r][0])) break;
      void'(dut_records[r].pop_front());
    end
  end
endfunction

// ---------------------------------------------------------------- service
task automatic drain_all();
  /*verilator no_inline_task*/
  for (int r = 0; r < NumRings; r++) drain_ring(r);
endtask

task automatic sync_model(int unsigned lag = sync_lag);
  /*verilator no_inline_task*/
  longint unsigned done;
  bit [31:0] seq_no;
  int unsigned tries = 0;
  read_block_index(done);
  if (!max_block_seen.exists(events_epoch) || done > max_block_seen[events_epoch])
    if (done < 64'h0100_0000_0000) max_block_seen[events_epoch] = done;
  core_cycles(64);
  if (sync_events && rings[2].enabled) begin
    reg_read(ring_reg(2, RingSequence), seq_no);
    do begin
      drain_ring(2);
      if (rings[2].next_sequence >= longint'(seq_no)) break;
      core_cycles(200);
      tries++;
    end while (tries < 500);
    if (rings[2].next_sequence < longint'(seq_no))
      fail($sformatf("event ring did not reach sequence %0d", seq_no));
  end
  drain_ring(0);
  drain_ring(1);
  last_block_done = done;
  advance_model(done, lag);
  compare_all();
endtask

// One process serves rings and interrupts and keeps the model in step; tests
// only wait on it, so the service code exists once.
bit  service_on;
bit  service_final;
int  service_final_lag;
event service_round;
event service_final_done;

task automatic service_loop();
  /*verilator no_inline_task*/
  forever begin
    wait (service_on || service_final);
    if (service_final) begin
      sync_model(service_final_lag);
      service_final = 1'b0;
      ->service_final_done;
      continue;
    end
    fork
      begin
        fork
          begin
            @(irq);
          end
          begin
            core_cycles(1500);
          end
        join_any
        disable fork;
      end
    join
    if (!service_on || !rst_n) continue;
    service_irq();
    sync_model();
    ->service_round;
  end
endtask

task automatic run_blocks(longint unsigned blocks);
  /*verilator no_inline_task*/
  longint unsigned start = last_block_done;
  service_on = 1'b1;
  while (last_block_done < start + blocks) @(service_round);
endtask

task automatic run_time(real ns);
  /*verilator no_inline_task*/
  real stop = $realtime + ns;
  service_on = 1'b1;
  while ($realtime < stop) @(service_round);
endtask

// Stops the service, then runs one final sync with the given lag
task automatic final_sync(int lag);
  /*verilator no_inline_task*/
  service_on = 1'b0;
  service_final_lag = lag;
  service_final = 1'b1;
  @(service_final_done);
endtask

// Stops the sample stream, lets every record land and compares the rest
task automatic finish_stream();
  /*verilator no_inline_task*/
  longint unsigned done;
  longint unsigned previous;
  int unsigned quiet = 0;
  service_on = 1'b0;
  u_fe_full.enable = 1'b0;
  u_fe_fast.enable = 1'b0;
  while (quiet < 3) begin
    wait_ns(20000.0);
    read_block_index(done);
    if (done == previous) quiet++;
    else quiet = 0;
    previous = done;
  end
  final_sync(0);
  wait_ns(10000.0);
  final_sync(0);
  report_leftovers();
  if (errors > 0) show_engine_state();
endtask

function automatic void report_leftovers();
  for (int r = 0; r < NumRings; r++) begin
    int n = model.pending(mgb_ring_e'(r));
    if (dut_records[r].size() > 0) begin
      fail($sformatf("ring %0d: %0d engine records with no model record, first %s", r,
                     dut_records[r].size(), show(strip(dut_records[r][0]))));
    end
    if (n > 0) begin
      mgb_expect_t item;
      void'(model.peek(mgb_ring_e'(r), 0, item));
      if (!allow_sequence_gaps)
        fail($sformatf("ring %0d: %0d model records never written, first %s", r, n,
                       show(item.record)));
    end
  end
  note($sformatf("blocks stepped %0d (lost %0d), records matched dump %0d meas %0d event %0d",
                 blocks_stepped, blocks_lost, matched[0], matched[1], matched[2]));
endfunction

// ---------------------------------------------------------------- B times of ring slots

task automatic collect_b_times();
  /*verilator no_inline_task*/
  mgb_axi_burst burst;
  forever begin
    mem.done.get(burst);
    b_time_of[burst.addr] = real'(burst.b_time);
    b_cycle_of[burst.addr] = burst.b_cycle;
  end
endtask

task automatic show_engine_state();
  /*verilator no_inline_task*/
  bit [31:0] v[8];
  for (int r = 0; r < NumRings; r++) begin
    for (int k = 0; k < 8; k++) reg_read(ring_reg(r, 16'(4 * k)), v[k]);
    note($sformatf("ring %0d: base %08h_%08h size %0d read %0d write %0d ctrl %0h drops %0d seq %0d", r,
                   v[1], v[0], v[2], v[3], v[4], v[5], v[6], v[7]));
  end
  reg_read(RegStatus, v[0]);
  reg_read(RegIrqStatus, v[1]);
  reg_read(RegBlocksLost, v[2]);
  reg_read(RegQueueDrops, v[3]);
  reg_read(RegFifoDrops, v[4]);
  note($sformatf("status %0h irq %08h lost %0d queue drops %0d fifo drops %0d; AXI aw %0d last %0d b %0d",
                 v[0], v[1], v[2], v[3], v[4], axi.aw_count, axi.last_count, axi.b_count));
endtask
