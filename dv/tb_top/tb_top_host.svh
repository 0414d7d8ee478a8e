// Host software layer: register access, rings, commits and commands

int unsigned errors;
int unsigned long_factor;
int unsigned blocks_arg;

// test length in blocks, overridden by +blocks=N
function automatic longint unsigned test_blocks(longint unsigned normal);
  return blocks_arg != 0 ? blocks_arg : normal * long_factor;
endfunction

function automatic void fail(string text);
  errors++;
  $display("%t ERROR [%s] %s", $time, test_name, text);
endfunction

function automatic void expect_true(bit ok, string text);
  if (!ok) fail(text);
endfunction

function automatic void note(string text);
  $display("%t [%s] %s", $time, test_name, text);
endfunction

task automatic finish_test();
  /*verilator no_inline_task*/
  errors += regs.errors;
  if (errors == 0) $display("PASS %s", test_name);
  else $display("FAIL %s (%0d errors)", test_name, errors);
  $finish;
endtask

task automatic core_cycles(int unsigned n);
  /*verilator no_inline_task*/
  repeat (n) @(posedge clk);
endtask

task automatic fe_cycles(int unsigned n);
  /*verilator no_inline_task*/
  repeat (n) @(posedge fe_clk);
endtask

task automatic wait_ns(real ns);
  /*verilator no_inline_task*/
  #(ns);
endtask

// ---------------------------------------------------------------- registers
task automatic reg_write(bit [15:0] addr, bit [31:0] data, mgb_axil_resp_e expected = AxilOkay,
                         bit [3:0] strobes = 4'hf);
  /*verilator no_inline_task*/
  regs.write(addr, data, expected, strobes);
endtask

task automatic reg_read(bit [15:0] addr, output bit [31:0] data,
                        input mgb_axil_resp_e expected = AxilOkay);
  /*verilator no_inline_task*/
  regs.read(addr, data, expected);
endtask

function automatic bit [15:0] ring_reg(int ring, bit [15:0] offset);
  return RegRingBase + 16'(ring) * RingStride + offset;
endfunction

function automatic bit [15:0] signal_reg(int entry, bit [15:0] offset);
  return RegSignalBase + 16'(entry) * SignalStride + offset;
endfunction

task automatic read_block_index(output longint unsigned block);
  /*verilator no_inline_task*/
  bit [31:0] lo;
  bit [31:0] hi;
  reg_read(RegBlockIndexLo, lo);
  reg_read(RegBlockIndexHi, hi);
  block = {hi, lo};
endtask

task automatic read_sample_index(output longint unsigned index);
  /*verilator no_inline_task*/
  bit [31:0] lo;
  bit [31:0] hi;
  reg_read(RegSampleIndexLo, lo);
  reg_read(RegSampleIndexHi, hi);
  index = {hi, lo};
endtask

// ---------------------------------------------------------------- resets
bit bfm_ready;

task automatic core_reset(real hold_ns = 50.0);
  /*verilator no_inline_task*/
  rst_n = 1'b0;
  #(hold_ns);
  @(negedge clk);
  rst_n = 1'b1;
endtask

task automatic fe_reset(real hold_ns = 100.0);
  /*verilator no_inline_task*/
  fe_rst_n = 1'b0;
  #(hold_ns);
  @(negedge fe_clk);
  fe_rst_n = 1'b1;
endtask

// ---------------------------------------------------------------- front-end sample capture
// Every accepted sample is kept as words of eight, per front-end count epoch,
// until the reference model takes the block.
int unsigned fe_epoch;
longint unsigned words_taken;
bit [63:0] word_store[longint unsigned];

function automatic longint unsigned word_key(int unsigned epoch, longint unsigned word);
  return (longint'(epoch) << 48) | word;
endfunction

always @(negedge fe_rst_n) begin
  fe_epoch++;
  words_taken = 0;
end

always @(negedge fe_clk) begin
  longint count;
  count = mgb_fe_count(fe_handle);
  while (longint'((words_taken + 1) * 8) <= count) begin
    bit [63:0] word;
    for (int lane = 0; lane < 8; lane++) begin
      int s;
      s = mgb_fe_get_sample(fe_handle, longint'(words_taken * 8 + lane));
      if (s < 0) fail($sformatf("sample %0d missing from the front-end record", words_taken * 8 + lane));
      word[8*lane+:8] = {s[3:0], s[7:4]};
    end
    word_store[word_key(fe_epoch, words_taken)] = word;
    words_taken++;
  end
end

function automatic longint unsigned fe_samples();
  return longint'(mgb_fe_count(fe_handle));
endfunction

// ---------------------------------------------------------------- rings
localparam bit [39:0] RingMemBase = 40'h12_0000_0000;

typedef struct {
  bit [39:0]       base;
  int unsigned     size;
  int unsigned     read_index;
  longint unsigned next_sequence;
  bit              sequence_known;
  int unsigned     records;
  int unsigned     gaps;
  bit              enabled;
} ring_state_t;

ring_state_t rings[NumRings];

task automatic setup_ring(int r, int unsigned size);
  /*verilator no_inline_task*/
  bit [31:0] value;
  rings[r].base = RingMemBase + 40'(r) * 40'h10_0000;
  rings[r].size = size;
  reg_write(ring_reg(r, RingBaseLo), rings[r].base[31:0]);
  reg_write(ring_reg(r, RingBaseHi), 32'(rings[r].base[39:32]));
  reg_write(ring_reg(r, RingSize), size);
  reg_read(ring_reg(r, RingWriteIndex), value);
  rings[r].read_index = value[15:0];
  reg_write(ring_reg(r, RingReadIndex), value[15:0]);
  reg_read(ring_reg(r, RingSequence), value);
  rings[r].next_sequence = value;
  rings[r].sequence_known = 1'b1;
  reg_write(ring_reg(r, RingCtrl), 32'h1);
  rings[r].enabled = 1'b1;
endtask

// Records read from memory, per ring, waiting for the model
mgb_record_t dut_records[NumRings][$];
bit allow_sequence_gaps = 1'b0;

// Record observers for tests (software loops, lock checks)
mgb_record_t seen_dumps[$];
mgb_record_t seen_meas[$];
mgb_record_t seen_events[$];
bit keep_seen = 1'b1;
real meas_landed[longint unsigned];
real b_time_of[bit [39:0]];
longint unsigned b_cycle_of[bit [39:0]];

task automatic drain_ring(int r);
  /*verilator no_inline_task*/
  bit [31:0] value;
  int unsigned write_index;
  int unsigned count;
  if (!rings[r].enabled) return;
  reg_read(ring_reg(r, RingWriteIndex), value);
  write_index = value[15:0];
  if (write_index >= rings[r].size) begin
    fail($sformatf("ring %0d WRITE_INDEX %0d not below SIZE %0d", r, write_index, rings[r].size));
    return;
  end
  count = (write_index + rings[r].size - rings[r].read_index) % rings[r].size;
  while (rings[r].read_index != write_index) begin
    mgb_record_t rec;
    bit [39:0] addr;
    addr = rings[r].base + 40'(64 * rings[r].read_index);
    for (int beat = 0; beat < 8; beat++) begin
      if (!mem.has_word(addr + 40'(8 * beat)))
        fail($sformatf("ring %0d record %0d below WRITE_INDEX not in memory", r, rings[r].read_index));
      rec[64*beat+:64] = mem.read_word(addr + 40'(8 * beat));
      mem.write_word(addr + 40'(8 * beat), 64'hdead_beef_dead_beef);
    end
    take_record(r, rec);
    rings[r].read_index = (rings[r].read_index + 1) % rings[r].size;
  end
  if (count > 0) reg_write(ring_reg(r, RingReadIndex), rings[r].read_index);
endtask

function automatic void take_record(int r, mgb_record_t rec);
  longint unsigned seq_no = rec.header.sequence_number;
  int expected_type = r + 1;
  if (int'(rec.header.rec_type) != expected_type)
    fail($sformatf("ring %0d record of type %0d", r, rec.header.rec_type));
  if (rings[r].sequence_known && seq_no != rings[r].next_sequence[31:0]) begin
    if (allow_sequence_gaps && seq_no > rings[r].next_sequence[31:0])
      rings[r].gaps += int'(seq_no - rings[r].next_sequence[31:0]);
    else
      fail($sformatf("ring %0d sequence %0d, expected %0d", r, seq_no, rings[r].next_sequence[31:0]));
  end
  rings[r].next_sequence = seq_no + 1;
  rings[r].sequence_known = 1'b1;
  rings[r].records++;
  dut_records[r].push_back(rec);
  if (r == 1) begin
    bit [39:0] addr = rings[r].base + 40'(64 * rings[r].read_index);
    if (b_time_of.exists(addr) && (!meas_landed.exists(rec.beat1) || b_time_of[addr] > meas_landed[rec.beat1]))
      meas_landed[rec.beat1] = b_time_of[addr];
  end
  if (keep_seen) begin
    if (r == 0) seen_dumps.push_back(rec);
    if (r == 1) seen_meas.push_back(rec);
  end
  if (r == 2) begin
    seen_events.push_back(rec);
    note_event(rec);
  end
endfunction

// ---------------------------------------------------------------- interrupts
bit [31:0] irq_seen;

task automatic service_irq();
  /*verilator no_inline_task*/
  bit [31:0] status;
  reg_read(RegIrqStatus, status);
  irq_seen |= status;
  if (status != 0) reg_write(RegIrqStatus, status);
endtask

// ---------------------------------------------------------------- signals and code memory
task automatic set_signal(int entry, mgb_signal_t s);
  /*verilator no_inline_task*/
  reg_write(signal_reg(entry, SigCtrl), {23'd0, s.boc_cos, s.boc_k, 3'd0, s.mem_code});
  reg_write(signal_reg(entry, SigLength), 32'(s.code_length));
  reg_write(signal_reg(entry, SigLfsr1Length), 32'(s.lfsr1_length));
  reg_write(signal_reg(entry, SigLfsr1Taps), s.lfsr1_taps);
  reg_write(signal_reg(entry, SigLfsr1Reload), 32'(s.lfsr1_reload));
  reg_write(signal_reg(entry, SigLfsr2Length), 32'(s.lfsr2_length));
  reg_write(signal_reg(entry, SigLfsr2Taps), s.lfsr2_taps);
  reg_write(signal_reg(entry, SigLfsr2Reload), 32'(s.lfsr2_reload));
  model.set_signal(entry, s);
endtask

function automatic mgb_signal_t ca_signal();
  mgb_signal_t s;
  s = '0;
  s.code_length = 1023;
  s.lfsr1_length = 10;
  s.lfsr1_taps = 32'h204;
  s.lfsr2_length = 10;
  s.lfsr2_taps = 32'h3a6;
  return s;
endfunction

task automatic code_mem_write(int word, bit [31:0] data, bit [3:0] strobes = 4'hf);
  /*verilator no_inline_task*/
  reg_write(RegCodeMemBase + 16'(4 * word), data, AxilOkay, strobes);
  model.code_write(word, data, strobes);
endtask

// ---------------------------------------------------------------- staging, commits, commands
function automatic mgb_chan_cfg_t make_cfg(int signal, int periods, logic [31:0] init1,
                                           logic [31:0] init2, int mem_base = 0);
  mgb_chan_cfg_t cfg;
  cfg = '0;
  cfg.signal = 3'(signal);
  cfg.int_periods = 8'(periods);
  cfg.tap_offset[0] = -10'sd256;
  cfg.tap_offset[1] = -10'sd128;
  cfg.tap_offset[2] = 10'sd0;
  cfg.tap_offset[3] = 10'sd128;
  cfg.tap_offset[4] = 10'sd256;
  cfg.lfsr1_init = init1;
  cfg.lfsr2_init = init2;
  cfg.mem_base = 9'(mem_base);
  return cfg;
endfunction

task automatic stage_commit(mgb_commit_req_t req);
  /*verilator no_inline_task*/
  bit [255:0] words;
  words = 256'(req.cfg);
  for (int k = 0; k < 8; k++) reg_write(RegStageCfg + 16'(4 * k), words[32*k+:32]);
  reg_write(RegStageCodeIndex, 32'(req.track.code_index));
  reg_write(RegStageCodeFrac, req.track.code_frac);
  reg_write(RegStageCodeRate, req.track.code_rate);
  reg_write(RegStageCarrierRate, req.track.carrier_rate);
  reg_write(RegStageCarrierPhaseLo, req.track.carrier_phase[31:0]);
  reg_write(RegStageCarrierPhaseHi, req.track.carrier_phase[63:32]);
  reg_write(RegStageLfsr1State, req.track.lfsr1_state);
  reg_write(RegStageLfsr2State, req.track.lfsr2_state);
  reg_write(RegStageLfsr1Count, 32'(req.track.lfsr1_count));
  reg_write(RegStageLfsr2Count, 32'(req.track.lfsr2_count));
  reg_write(RegStageIntCount, 32'(req.track.int_count));
  reg_write(RegStagePeriodIndex, 32'(req.track.period_index));
  reg_write(RegCommitBlockLo, req.target[31:0]);
  reg_write(RegCommitBlockHi, 32'(req.target[BlockIndexWidth-1:32]));
endtask

// Host requests wait here until the model reaches the block they belong to
typedef enum int {
  ReqCommit,
  ReqCancel,
  ReqCommand,
  ReqNextVisit,
  ReqEpoch
} req_kind_e;

typedef struct {
  req_kind_e       kind;
  int unsigned     epoch;
  longint unsigned post_block;
  mgb_commit_req_t commit;
  mgb_cmd_req_t    command;
  bit              epoch_enable;
  longint unsigned epoch_start;
  int unsigned     epoch_period;
} host_req_t;

host_req_t host_reqs[$];
longint unsigned last_block_done;

// Requests take effect from block last_done + 2 on at the latest, so the
// model posts them just before that block.
task automatic commit_channel(mgb_commit_req_t req, mgb_axil_resp_e expected = AxilOkay);
  /*verilator no_inline_task*/
  host_req_t item;
  longint unsigned done;
  stage_commit(req);
  read_block_index(done);
  last_block_done = done;
  if (req.target < done + 3 && expected == AxilOkay)
    note($sformatf("commit of channel %0d for block %0d with block %0d done", req.channel,
                   req.target, done));
  reg_write(RegCommit, {23'd0, req.start, 2'd0, req.channel}, expected);
  if (expected != AxilOkay) return;
  item.kind = ReqCommit;
  item.epoch = stream_epoch_now();
  item.post_block = done + 2;
  item.commit = req;
  host_reqs.push_back(item);
endtask

task automatic cancel_commit(int channel);
  /*verilator no_inline_task*/
  host_req_t item;
  longint unsigned done;
  read_block_index(done);
  reg_write(RegCommitCancel, 32'(channel));
  item.kind = ReqCancel;
  item.epoch = stream_epoch_now();
  item.post_block = done + 2;
  item.commit = '0;
  item.commit.op = CommitCancel;
  item.commit.channel = 6'(channel);
  host_reqs.push_back(item);
endtask

task automatic issue_command(int channel, logic [31:0] carrier_rate, logic [31:0] code_rate,
                             longint unsigned target, bit next_visit = 1'b0,
                             mgb_axil_resp_e expected = AxilOkay);
  /*verilator no_inline_task*/
  host_req_t item;
  longint unsigned done;
  reg_write(RegCmdCarrierRate, carrier_rate);
  reg_write(RegCmdCodeRate, code_rate);
  reg_write(RegCmdBlockLo, target[31:0]);
  reg_write(RegCmdBlockHi, 32'(target[54:32]));
  read_block_index(done);
  last_block_done = done;
  reg_write(RegCmdIssue, {23'd0, next_visit, 2'd0, 6'(channel)}, expected);
  if (expected != AxilOkay) return;
  item.kind = next_visit ? ReqNextVisit : ReqCommand;
  item.epoch = stream_epoch_now();
  item.post_block = done + 1;
  item.command = '0;
  item.command.channel = 6'(channel);
  item.command.carrier_rate = carrier_rate;
  item.command.code_rate = code_rate;
  item.command.target = 55'(target);
  item.command.next_visit = next_visit;
  host_reqs.push_back(item);
endtask

task automatic set_epochs(bit enable, longint unsigned start, int unsigned period,
                          mgb_axil_resp_e expected = AxilOkay);
  /*verilator no_inline_task*/
  host_req_t item;
  longint unsigned done;
  reg_write(RegEpochStartLo, start[31:0]);
  reg_write(RegEpochStartHi, start[63:32]);
  reg_write(RegEpochPeriod, period);
  read_block_index(done);
  reg_write(RegEpochCtrl, 32'(enable), expected);
  if (expected != AxilOkay) return;
  item.kind = ReqEpoch;
  item.epoch = stream_epoch_now();
  item.post_block = done + 2;
  item.epoch_enable = enable;
  item.epoch_start = start;
  item.epoch_period = period;
  host_reqs.push_back(item);
endtask

// ---------------------------------------------------------------- engine setup
int unsigned ring_size_of[NumRings] = '{1024, 1024, 1024, 0};

// a ring of size zero is left disabled
task automatic init_engine();
  /*verilator no_inline_task*/
  for (int r = 0; r < NumRings; r++) if (ring_size_of[r] != 0) setup_ring(r, ring_size_of[r]);
  reg_write(RegIrqEnable, 32'h7fff_ffff);
endtask

// Rates in the units of the specification
function automatic logic [31:0] carrier_rate_of(real doppler_hz, real fs);
  return 32'($rtoi(doppler_hz / fs * 4294967296.0 + (doppler_hz >= 0 ? 0.5 : -0.5)));
endfunction

function automatic logic [31:0] code_rate_of(real chips_per_s, real fs);
  real r = chips_per_s / fs * 4294967296.0;
  longint unsigned v = longint'(r + 0.5);
  return v[31:0];
endfunction
