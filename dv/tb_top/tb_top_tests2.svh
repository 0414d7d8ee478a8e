// Tests of codes, corner cases, time events, resets, records and registers

// ---------------------------------------------------------------- codes
task automatic commit_signal(int channel, int entry, int unsigned length, bit [31:0] rate, real doppler,
                             longint unsigned target, logic [31:0] init1, logic [31:0] init2,
                             int periods, int mem_base = 0, int code_index = 5);
  /*verilator no_inline_task*/
  mgb_commit_req_t req;
  req = '0;
  req.op = CommitAdd;
  req.channel = 6'(channel);
  req.start = 1'b1;
  req.target = 55'(target);
  req.cfg = make_cfg(entry, periods, init1, init2, mem_base);
  req.track.code_rate = rate;
  req.track.carrier_rate = carrier_rate_of(doppler, fs_model);
  req.track.carrier_phase = 64'h0000_0003_4000_0000;
  req.track.code_index = 24'(code_index % length);
  req.track.code_frac = 32'h8000_0000;
  req.track.int_count = 8'(periods);
  model.fill_lfsr(req);
  wait_commit_room();
  commit_channel(req);
endtask

task automatic test_codes();
  /*verilator no_inline_task*/
  mgb_signal_t s;
  longint unsigned done;
  int unsigned mem_words = 4096 / 32;
  select_front_end(1'b1);
  add_ca_sats(2);
  // satellite 2: a 13-stage register alone, chip rate just below the sample rate
  void'(mgb_fe_sat_lfsr(fe_handle, 2, 13, 32'h100d, 32'h1, 0, 0, 0, 0, 0, 8191));
  void'(mgb_fe_sat_signal(fe_handle, 2, 50.0, 0.999 * FastRateHz, 100.0, 0.0, 0, 1 << 30));
  void'(mgb_fe_sat_dynamics(fe_handle, 2, 500.0, 0.0, 0.0, -1));
  // satellite 3: memory code with BOC(1,1)
  void'(mgb_fe_sat_memory(fe_handle, 3, 4092));
  void'(mgb_fe_sat_boc(fe_handle, 3, 2, 0));
  void'(mgb_fe_sat_signal(fe_handle, 3, 50.0, 1.023e6 / 2.0, 10.0, 0.0, 0, 1 << 30));
  void'(mgb_fe_sat_dynamics(fe_handle, 3, -800.0, 0.0, 0.0, -1));
  bring_up(1'b1);

  // memory codes: a 4,092-chip code at word 3 and a 64-chip code at the
  // last word, which wraps to bit 0 of the memory
  for (int w = 0; w < 128; w++) begin
    bit [31:0] bits = $urandom();
    code_mem_write(24 + w, bits);
    if (w < 128 && 32 * w < 4092) void'(mgb_fe_sat_memory_word(fe_handle, 3, w, bits));
  end
  code_mem_write(4088, $urandom());
  code_mem_write(4089, $urandom());
  code_mem_write(4094, $urandom());
  code_mem_write(4095, $urandom());
  code_mem_write(0, $urandom());
  code_mem_write(1, $urandom(), 4'b0101);

  s = '0;
  s.code_length = 8191;
  s.lfsr1_length = 13;
  s.lfsr1_taps = 32'h100d;
  set_signal(1, s);
  s = '0;
  s.mem_code = 1'b1;
  s.boc_k = 4'd2;
  s.code_length = 4092;
  set_signal(2, s);
  s = '0;
  s.mem_code = 1'b1;
  s.boc_k = 4'd3;
  s.boc_cos = 1'b1;
  s.code_length = 64;
  set_signal(3, s);
  // L5-like pair with a short-cycled first register
  s = '0;
  s.code_length = 10230;
  s.lfsr1_length = 13;
  s.lfsr1_taps = 32'h0d81;
  s.lfsr1_reload = 24'd8190;
  s.lfsr2_length = 13;
  s.lfsr2_taps = 32'h1b2c;
  set_signal(4, s);
  // a 32-stage register with a reload and a one-stage register
  s = '0;
  s.code_length = 1000;
  s.lfsr1_length = 32;
  s.lfsr1_taps = 32'h8020_0003;
  s.lfsr1_reload = 24'd777;
  s.lfsr2_length = 1;
  s.lfsr2_taps = 32'h1;
  s.boc_k = 4'd15;
  set_signal(5, s);
  // register 2 off, shortest code length
  s = '0;
  s.code_length = 64;
  s.lfsr1_length = 7;
  s.lfsr1_taps = 32'h41;
  s.lfsr2_length = 0;
  set_signal(6, s);

  read_block_index(done);
  commit_ca(0, 0, 1, done + 4, 0.0, 0.0, 0.0, 1);
  commit_signal(1, 1, 8191, 32'hffbe_76c8, 500.0, done + 5, 32'h1, 32'h0, 2, 0, 100);
  commit_signal(2, 2, 4092, code_rate_of(1.023e6 / 2.0, fs_model), -800.0, done + 5, 0, 0, 1, 3, 10);
  commit_signal(3, 3, 64, 32'hff00_0000, 0.0, done + 6, 0, 0, 8, 511, 0);
  commit_signal(4, 4, 10230, 32'hd000_0000, 100.0, done + 6, 32'h1fff, 32'h0ac5, 1, 0, 9000);
  commit_signal(5, 5, 1000, 32'hfff0_0000, -200.0, done + 7, 32'hdead_beef, 32'h1, 1, 0, 999);
  commit_signal(6, 6, 64, 32'hfffe_0000, 50.0, done + 7, 32'h55, 32'h0, 8, 0, 63);
  // chip rate just below the sample rate on a C/A code too
  commit_signal(7, 0, 1023, 32'hffff_fff0, 0.0, done + 8, 32'h3ff, 32'(mgb_fe_ca_g2_init(5)), 1, 0, 1022);
  wait_channels_enabled(8);
  read_block_index(done);
  set_epochs(1'b1, 512 * (done + 3) + 255, 2000);
  run_blocks(test_blocks(160));
  finish_stream();
  expect_true(matched[0] > 100, "too few dumps from the code channels");
endtask

// ---------------------------------------------------------------- corner cases
// Code epochs on lane 0, between lanes and on the last sample of a block,
// also in the commit block itself, with measurement epochs on the same samples
task automatic test_corner_epoch_edge();
  /*verilator no_inline_task*/
  longint unsigned done, base;
  int offsets[8] = '{511, 0, 8 * 17 + 5, 8 * 40, 7, 8 * 63, 8 * 63 + 7, 255};
  select_front_end(1'b1);
  add_ca_sats(4);
  bring_up(1'b1);
  read_block_index(done);
  base = done + 5;
  for (int c = 0; c < 8; c++) commit_ca_epoch(c, 1 + c, base + c / 4, 512 * (base + c / 4) + offsets[c], 0.0, 1);
  // later epochs of the same channels walk across blocks; these land on the
  // first code epoch of later blocks
  for (int c = 8; c < 12; c++) begin
    wait_commit_room();
    read_block_index(done);
    commit_ca_epoch(c, 1 + c, done + 4, 512 * (done + 10) + offsets[c - 8], 1500.0, 2);
  end
  read_block_index(done);
  set_epochs(1'b1, 512 * (done + 4) + 511, 512 * 5 + 505);
  run_blocks(test_blocks(200));
  finish_stream();
  expect_true(matched[0] > 100, "too few dumps");
endtask

// Rate updates in blocks holding epochs and boundaries
task automatic test_corner_rate_epoch();
  /*verilator no_inline_task*/
  longint unsigned done, now;
  select_front_end(1'b1);
  add_ca_sats(4);
  bring_up(1'b1);
  read_block_index(done);
  for (int c = 0; c < 4; c++) commit_ca_epoch(c, 1 + c, done + 4, 512 * (done + 6) + 100 * c + 3, 200.0 * c, 1);
  wait_channels_enabled(4);
  read_block_index(done);
  set_epochs(1'b1, 512 * (done + 4) + 301, 2048);
  for (int k = 0; k < test_blocks(120); k++) begin
    run_blocks(1);
    read_block_index(now);
    // every channel gets a new rate for every block, so some land on epoch blocks
    if (command_pending_target[k % 4] <= now) begin
      command_pending_target[k % 4] = now + 3;
      issue_command(k % 4, carrier_rate_of(200.0 * (k % 4) + 10.0 * (k % 7), fs_model),
                    code_rate_of(CaChipRate * (1.0 + 0.3e-6 * (k % 5)), fs_model), now + 3);
    end
  end
  finish_stream();
endtask

// PRN reprogrammed while active, a commit cancelling a pending command, a
// late commit, and several commits for one block in descending order
bit commit_late_at[longint unsigned];

task automatic test_corner_prn_reprogram();
  /*verilator no_inline_task*/
  longint unsigned done;
  select_front_end(1'b1);
  add_ca_sats(6);
  bring_up(1'b1);
  read_block_index(done);
  for (int c = 5; c >= 0; c--) commit_ca(c, c, 1 + 4 * c, done + 5, 0.0, 0.0, 0.0, 1 + c % 2);
  wait_channels_enabled(6);
  run_blocks(20);
  // new PRN and Doppler on running channels, the new epoch on lane 0,
  // mid-group and on the last sample of the commit block
  read_block_index(done);
  commit_ca_epoch(0, 9, done + 5, 512 * (done + 5) + 0, 900.0, 1);
  commit_ca_epoch(1, 11, done + 5, 512 * (done + 5) + 8 * 30 + 3, -700.0, 2);
  commit_ca_epoch(2, 14, done + 5, 512 * (done + 5) + 511, 300.0, 1);
  // a pending command discarded by a commit
  read_block_index(done);
  issue_command(3, carrier_rate_of(123.0, fs_model), code_rate_of(CaChipRate, fs_model), done + 12);
  commit_ca(3, 3, 13, done + 6, 0.0, 0.0, 0.0, 1);
  run_blocks(30);
  // a stop commit
  read_block_index(done);
  commit_ca(5, 5, 21, done + 4, 0.0, 0.0, 0.0, 1, 1'b0);
  run_blocks(20);
  finish_stream();
  expect_true(matched[2] > 10, "too few events");
endtask

// ---------------------------------------------------------------- lost-block windows
// Blocks that a test lost on purpose, as bounds for the counters, and the
// first block after each disturbance, which must arrive whole
longint unsigned drops_min;
longint unsigned drops_max;
int unsigned     lost_min;
int unsigned     lost_max;
longint unsigned first_whole[$];

// Every block holding a word of certain_first..certain_last must be lost. A
// block that holds only words of possible_first..possible_last outside that
// range is the synchronizer race at an edge and may go either way. When no
// word can be dropped, the block of the stall itself must arrive whole.
function automatic void expect_dropped_words(longint unsigned certain_first, longint unsigned certain_last,
                                             longint unsigned possible_first, longint unsigned possible_last);
  longint unsigned whole;
  if (possible_first > possible_last) begin
    whole = possible_first / 64;
    ready_watch[block_key(model_epoch, whole)] = 1'b0;
    first_whole.push_back(whole);
    return;
  end
  drops_max += possible_last - possible_first + 1;
  if (certain_first <= certain_last) drops_min += certain_last - certain_first + 1;
  for (longint unsigned b = possible_first / 64; b <= possible_last / 64; b++) begin
    bit must;
    must = certain_first <= certain_last && certain_first <= 64 * b + 63 && certain_last >= 64 * b;
    if (must) expect_lost(model_epoch, b, b);
    else allow_lost(model_epoch, b, b);
    lost_max++;
    if (must) lost_min++;
    if (must) note($sformatf("block %0d must be lost", b));
    else note($sformatf("block %0d may be lost", b));
  end
  whole = possible_last / 64 + 1;
  ready_watch[block_key(model_epoch, whole)] = 1'b0;
  first_whole.push_back(whole);
endfunction

// The first block after each disturbance was stepped ready with all 64 words,
// and every channel has a dump over it, compared with the model like all others
task automatic check_first_whole(int channels);
  /*verilator no_inline_task*/
  foreach (first_whole[k]) begin
    longint unsigned b;
    bit [63:0] covered;
    b = first_whole[k];
    covered = '0;
    expect_true(ready_watch[block_key(model_epoch, b)],
                $sformatf("block %0d after a disturbance was not processed with all its words", b));
    foreach (seen_dumps[j])
      if (seen_dumps[j].beat1 > 512 * b && !seen_dumps[j].header.flags[DumpFlagTruncated])
        covered[seen_dumps[j].header.channel] = 1'b1;
    for (int c = 0; c < channels; c++)
      expect_true(covered[c], $sformatf("channel %0d has no dump over block %0d", c, b));
  end
endtask

task automatic expect_counter_range(bit [15:0] addr, string name, longint unsigned low, longint unsigned high);
  /*verilator no_inline_task*/
  bit [31:0] value;
  reg_read(addr, value);
  expect_true(value >= low && value <= high,
              $sformatf("%s is %0d, expected %0d to %0d", name, value, low, high));
endtask

// Stops the core clock from word start_word to word restart_word of the
// front end and names the blocks that must be lost. While the reader stands
// the FIFO keeps three words (four just after a write, until the read 3 to 5
// core cycles later). With a0 = n0 / 8 words complete at the stop, of which
// the last may still be in the packer, the FIFO of eight fills up to word
// a0 + 4 or a0 + 5, so the first dropped word is a0 + 3 to a0 + 5. The
// last word completed before the restart (a1 - 1, with a1 = n1 / 8) meets a
// full FIFO. Word a1 may meet it too, because the reader's first read
// reaches the writer through two synchronizer flops. Sample counts are read
// at a clock edge and may be one behind, which the bounds include.
task automatic stall_core(longint unsigned start_word, longint unsigned restart_word);
  /*verilator no_inline_task*/
  longint unsigned n0, n1;
  longint unsigned d0_low, d0_high, d1_low, d1_high;
  while (fe_samples() < 8 * start_word + 4) @(posedge fe_clk);
  core_gate = 1'b1;
  n0 = fe_samples();
  while (fe_samples() < 8 * restart_word + 2) @(posedge fe_clk);
  core_gate = 1'b0;
  n1 = fe_samples();
  d0_low = (n0 - 1) / 8 + 3;
  d0_high = (n0 + 1) / 8 + 5;
  d1_low = (n1 - 1) / 8 - 1;
  d1_high = (n1 + 1) / 8;
  note($sformatf("core stopped from sample %0d to %0d, dropped words from %0d..%0d to %0d..%0d", n0, n1,
                 d0_low, d0_high, d1_low, d1_high));
  expect_dropped_words(d0_high, d1_low, d0_low, d1_high);
endtask

// Overflow of the crossing FIFO by stopping the core clock mid-integration.
// A stall of two words fits in the FIFO and loses nothing. Longer stalls lose
// exactly the blocks that hold dropped words: one block, two blocks, a start
// edge and an end edge on a block boundary.
task automatic test_corner_fe_overflow();
  /*verilator no_inline_task*/
  longint unsigned done, base;
  longint unsigned words[5][2] = '{'{20, 22}, '{10, 40}, '{10, 85}, '{60, 140}, '{20, 128}};
  select_front_end(1'b1);
  add_ca_sats(4);
  bring_up(1'b1);
  read_block_index(done);
  for (int c = 0; c < 4; c++) commit_ca(c, c, 1 + 4 * c, done + 4, 0.0, 0.0, 0.0, 4);
  wait_channels_enabled(4);
  read_block_index(done);
  set_epochs(1'b1, 512 * (done + 4) + 17, 1536);
  run_blocks(12);
  for (int k = 0; k < 5; k++) begin
    base = fe_samples() / 512 + 2;
    stall_core(64 * base + words[k][0], 64 * base + words[k][1]);
    run_blocks(10);
    if (k == 0) begin
      expect_counter(RegFifoDrops, "FIFO_DROPS after a stall of two words", 1'b0);
      expect_counter(RegBlocksLost, "BLOCKS_LOST after a stall of two words", 1'b0);
    end
  end
  run_blocks(10);
  finish_stream();
  expect_counter_range(RegFifoDrops, "FIFO_DROPS", drops_min, drops_max);
  expect_counter_range(RegBlocksLost, "BLOCKS_LOST", lost_min, lost_max);
  expect_counter(RegSlotBusy, "SLOT_BUSY", 1'b0);
  expect_true(blocks_lost >= lost_min && blocks_lost <= lost_max,
              $sformatf("%0d blocks stepped lost, expected %0d to %0d", blocks_lost, lost_min, lost_max));
  expect_true(irq_seen[IrqFifoDrop], "FIFO_DROP interrupt not seen");
  check_first_whole(4);
endtask

// Sample-ring overflow with the correlator held by STOP. Once STOPPED is up
// and BLOCK_INDEX reads s, the four slots take blocks s + 1 to s + 4, and
// every later block finds its slot busy until STOP is cleared. STOP is
// cleared early in block x = s + 8, after its first word met the busy slot,
// so s + 5 to s + 8 are lost. Block x + 1 reuses the slot of s + 1, which
// is released after one block of four visits (about 350 cycles), while its
// first word arrives about 800 cycles after the clear, so it must be whole.
task automatic test_corner_ring_overflow();
  /*verilator no_inline_task*/
  longint unsigned done, stopped_at, clear_block, now;
  bit [31:0] status;
  int unsigned tries = 0;
  select_front_end(1'b1);
  add_ca_sats(4);
  bring_up(1'b1);
  read_block_index(done);
  for (int c = 0; c < 4; c++) commit_ca(c, c, 1 + 4 * c, done + 4, 0.0, 0.0, 0.0, 2);
  wait_channels_enabled(4);
  run_blocks(20);
  reg_write(RegCtrl, 32'h1);
  do begin
    reg_read(RegStatus, status);
    tries++;
  end while (!status[StatusStoppedBit] && tries < 1000);
  expect_true(status[StatusStoppedBit], "STATUS.STOPPED low under STOP");
  read_block_index(stopped_at);
  clear_block = stopped_at + 8;
  expect_true(fe_samples() < 512 * clear_block, "the front end passed the planned clear block before STOP held");
  expect_lost(model_epoch, stopped_at + 5, clear_block);
  lost_min = 4;
  lost_max = 4;
  ready_watch[block_key(model_epoch, clear_block + 1)] = 1'b0;
  first_whole.push_back(clear_block + 1);
  while (fe_samples() < 512 * clear_block + 96) @(posedge fe_clk);
  read_block_index(now);
  expect_true(now == stopped_at, $sformatf("BLOCK_INDEX moved from %0d to %0d under STOP", stopped_at, now));
  reg_write(RegCtrl, 32'h0);
  expect_true(fe_samples() < 512 * clear_block + 200,
              $sformatf("STOP cleared at sample %0d, too late in block %0d", fe_samples(), clear_block));
  note($sformatf("stopped after block %0d, cleared in block %0d", stopped_at, clear_block));
  run_blocks(30);
  finish_stream();
  expect_counter_range(RegSlotBusy, "SLOT_BUSY", 4, 4);
  expect_counter_range(RegBlocksLost, "BLOCKS_LOST", 4, 4);
  expect_counter(RegFifoDrops, "FIFO_DROPS", 1'b0);
  expect_true(blocks_lost == 4, $sformatf("%0d blocks stepped lost, expected 4", blocks_lost));
  expect_true(irq_seen[IrqSlotBusy], "SLOT_BUSY interrupt not seen");
  check_first_whole(4);
endtask

// Data-bit transitions inside 4 ms and 10 ms integrations
task automatic test_corner_data_bit();
  /*verilator no_inline_task*/
  longint unsigned done;
  int straddled = 0;
  select_front_end(1'b1);
  add_ca_sats(3, 55.0);
  bring_up(1'b1);
  read_block_index(done);
  commit_ca(0, 0, 1, done + 4, 0.0, 0.0, 0.0, 4);
  commit_ca(1, 1, 4, done + 4, 0.0, 0.0, 0.0, 10);
  commit_ca(2, 2, 9, done + 4, 0.0, 0.0, 0.0, 7);
  wait_channels_enabled(3);
  run_blocks(test_blocks(500));
  finish_stream();
  foreach (seen_dumps[k]) begin
    mgb_record_t rec = seen_dumps[k];
    int c = int'(rec.header.channel);
    int periods = c == 0 ? 4 : c == 1 ? 10 : 7;
    longint unsigned end_index = rec.beat1;
    longint unsigned start_index;
    if (end_index < periods * 2048) continue;
    start_index = end_index - periods * 2046;
    if (truth_at(c, start_index).data != truth_at(c, end_index - 2).data) straddled++;
  end
  note($sformatf("%0d dumps hold a data-bit transition", straddled));
  expect_true(straddled > 3, "no integration held a data-bit transition");
endtask
