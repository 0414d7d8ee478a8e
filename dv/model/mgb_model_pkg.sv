// SystemVerilog view of the reference model (C++ behind DPI-C)

package mgb_model_pkg;
  import mgb_pkg::*;

  // Model options
  localparam int OptBlockLostEvent = 0;
  localparam int OptEpochOffEvent = 1;
  localparam int OptCheckClosedForm = 2;
  localparam int OptRestartEvents = 3;
  localparam int OptLoopEngine = 4;
  localparam int OptLoopStaleEvent = 5;
  localparam int OptChannels = 6;
  localparam int OptCommitEntries = 7;
  localparam int OptRestartLoopCommandEvent = 8;

  // Commit outcomes at posting
  localparam int CommitOk = 0;
  localparam int CommitBusy = 1;
  localparam int CommitFull = 2;
  localparam int CommitInvalid = 3;

  // Command outcomes at posting
  localparam int CommandOk = 0;
  localparam int CommandNotEnabled = 1;
  localparam int CommandHardwareLoop = 2;

  import "DPI-C" function chandle mgbm_new();
  import "DPI-C" function void mgbm_free(chandle handle);
  import "DPI-C" function void mgbm_reset(chandle handle);
  import "DPI-C" function void mgbm_set_option(
    chandle handle,
    int option,
    int value
  );
  import "DPI-C" function void mgbm_set_signal(
    chandle handle,
    int entry,
    int mem_code,
    int boc_k,
    int boc_cos,
    int length,
    int l1_length,
    int l1_taps,
    int l1_reload,
    int l2_length,
    int l2_taps,
    int l2_reload
  );
  import "DPI-C" function void mgbm_code_write(
    chandle handle,
    int word,
    int data,
    int strobes
  );
  import "DPI-C" function int mgbm_commit(
    chandle handle,
    int channel,
    int start,
    longint target,
    input bit [255:0] cfg,
    int code_index,
    int code_frac,
    int code_rate,
    int carrier_rate,
    longint carrier_phase,
    int lfsr1_state,
    int lfsr2_state,
    int lfsr1_count,
    int lfsr2_count,
    int int_count,
    int period_index
  );
  import "DPI-C" function int mgbm_commit_cancel(
    chandle handle,
    int channel
  );
  import "DPI-C" function int mgbm_command(
    chandle handle,
    int channel,
    int carrier_rate,
    int code_rate,
    longint target,
    int next_visit,
    int generation
  );
  import "DPI-C" function int mgbm_command_at(
    chandle handle,
    int channel,
    int carrier_rate,
    int code_rate,
    longint target,
    int next_visit,
    int generation,
    longint effective_block
  );
  import "DPI-C" function void mgbm_epoch_schedule(
    chandle handle,
    int enable,
    longint start,
    int period
  );
  import "DPI-C" function void mgbm_put_word(
    chandle handle,
    longint word_index,
    longint data
  );
  import "DPI-C" function void mgbm_block(
    chandle handle,
    int kind,
    longint block,
    output int epoch,
    output int late,
    output int offset
  );
  import "DPI-C" function void mgbm_block_tagged(
    chandle handle,
    int kind,
    longint block,
    int epoch,
    int late,
    int offset
  );
  import "DPI-C" function int mgbm_pop(
    chandle handle,
    int ring,
    output bit [511:0] record,
    output longint group,
    output int channel,
    output int rates,
    output int carrier_rate,
    output int code_rate
  );
  import "DPI-C" function int mgbm_peek(
    chandle handle,
    int ring,
    int position,
    output bit [511:0] record,
    output longint group,
    output int channel,
    output int rates,
    output int carrier_rate,
    output int code_rate
  );
  import "DPI-C" function int mgbm_remove(
    chandle handle,
    int ring,
    int position
  );
  import "DPI-C" function int mgbm_pending(
    chandle handle,
    int ring
  );
  import "DPI-C" function void mgbm_lfsr_for_chip(
    chandle handle,
    int signal,
    int init1,
    int init2,
    int chip,
    output int state1,
    output int state2,
    output int count1,
    output int count2
  );
  import "DPI-C" function void mgbm_lfsr_behind(
    chandle handle,
    int signal,
    int init1,
    int init2,
    int code_index,
    output int state1,
    output int state2,
    output int count1,
    output int count2
  );
  import "DPI-C" function void mgbm_channel(
    chandle handle,
    int channel,
    output int enabled,
    output int error,
    output int accumulating,
    output int generation,
    output longint phi,
    output int carrier_rate,
    output int code_index,
    output int code_frac,
    output int code_rate,
    output int int_count,
    output int period_index,
    output int commit_pending,
    output int command_pending
  );
  import "DPI-C" function void mgbm_clear_error(
    chandle handle,
    int channel
  );
  import "DPI-C" function longint mgbm_next_block(chandle handle);
  import "DPI-C" function void mgbm_set_profile(
    chandle handle,
    int profile,
    input bit [255:0] words
  );
  import "DPI-C" function void mgbm_loop_mode_at(
    chandle handle,
    int channel,
    int hw_loop,
    longint effective_block
  );
  import "DPI-C" function int mgbm_hw_loop(
    chandle handle,
    int channel
  );
  import "DPI-C" function longint mgbm_loop_status(
    chandle handle,
    int channel
  );
  import "DPI-C" function string mgbm_warnings(chandle handle);

  // One expected record with the block step that produced it. A dump also
  // gives the rates that its item's loop fields carry (rates_known set).
  typedef struct {
    mgb_record_t                 record;
    longint                      group;
    int                          channel;
    bit                          rates_known;
    logic [CarrierRateWidth-1:0] carrier_rate;
    logic [CodeRateWidth-1:0]    code_rate;
  } mgb_expect_t;

  typedef struct {
    bit                           enabled;
    bit                           error;
    bit                           accumulating;
    logic [GenerationWidth-1:0]   generation;
    logic [CarrierPhaseWidth-1:0] carrier_phase;
    logic [CarrierRateWidth-1:0]  carrier_rate;
    logic [CodeIndexWidth-1:0]    code_index;
    logic [CodeFracWidth-1:0]     code_frac;
    logic [CodeRateWidth-1:0]     code_rate;
    logic [IntCountWidth-1:0]     int_count;
    logic [PeriodIndexWidth-1:0]  period_index;
    bit                           commit_pending;
    bit                           command_pending;
  } mgb_model_channel_t;

  class mgb_model;
    chandle handle;

    function new();
      handle = mgbm_new();
    endfunction

    function void reset();
      mgbm_reset(handle);
    endfunction

    function void set_option(int option, int value);
      mgbm_set_option(handle, option, value);
    endfunction

    function void set_signal(int entry, mgb_signal_t s);
      mgbm_set_signal(handle, entry, int'(s.mem_code), int'(s.boc_k), int'(s.boc_cos),
                      int'(s.code_length), int'(s.lfsr1_length), s.lfsr1_taps, int'(s.lfsr1_reload),
                      int'(s.lfsr2_length), s.lfsr2_taps, int'(s.lfsr2_reload));
    endfunction

    // word = code-memory bit address / 32
    function void code_write(int word, logic [31:0] data, logic [3:0] strobes);
      mgbm_code_write(handle, word, data, int'(strobes));
    endfunction

    // CommitAdd returns CommitOk, CommitBusy, CommitFull or CommitInvalid;
    // CommitCancel returns 1 when a pending commit was cancelled
    function int commit(mgb_commit_req_t req);
      if (req.op == CommitCancel) return mgbm_commit_cancel(handle, int'(req.channel));
      return mgbm_commit(
          handle,
          int'(req.channel),
          int'(req.start),
          longint'(req.target),
          256'(req.cfg),
          int'(req.track.code_index),
          req.track.code_frac,
          req.track.code_rate,
          req.track.carrier_rate,
          req.track.carrier_phase,
          req.track.lfsr1_state,
          req.track.lfsr2_state,
          int'(req.track.lfsr1_count),
          int'(req.track.lfsr2_count),
          int'(req.track.int_count),
          int'(req.track.period_index)
      );
    endfunction

    // generation -1 stamps the channel's generation at posting
    function int command(mgb_cmd_req_t req, int generation = -1);
      return mgbm_command(
          handle,
          int'(req.channel),
          req.carrier_rate,
          req.code_rate,
          longint'(req.target),
          int'(req.next_visit),
          generation
      );
    endfunction

    function int command_at(mgb_cmd_req_t req, longint unsigned effective_block,
                            int generation = -1);
      return mgbm_command_at(
          handle,
          int'(req.channel),
          req.carrier_rate,
          req.code_rate,
          longint'(req.target),
          int'(req.next_visit),
          generation,
          effective_block
      );
    endfunction

    function void epoch_schedule(bit enable, longint unsigned start, int unsigned period);
      mgbm_epoch_schedule(handle, int'(enable), start, period);
    endfunction

    function void put_word(longint unsigned word_index, logic [63:0] data);
      mgbm_put_word(handle, word_index, data);
    endfunction

    // processes one block-stream item and returns it with the tag from the schedule
    function mgb_block_tag_t block(mgb_block_t blk);
      int epoch, late, offset;
      mgb_block_tag_t tag;
      mgbm_block(handle, int'(blk.kind), longint'(blk.block), epoch, late, offset);
      tag.blk = blk;
      tag.epoch = epoch[0];
      tag.epoch_late = late[0];
      tag.epoch_offset = BlockOffsetWidth'(offset);
      return tag;
    endfunction

    function void block_tagged(mgb_block_tag_t tag);
      mgbm_block_tagged(handle, int'(tag.blk.kind), longint'(tag.blk.block), int'(tag.epoch),
                        int'(tag.epoch_late), int'(tag.epoch_offset));
    endfunction

    function bit pop(mgb_ring_e ring, output mgb_expect_t item);
      bit [511:0] bits;
      longint group;
      int channel, rates, carrier_rate, code_rate;
      if (mgbm_pop(handle, int'(ring), bits, group, channel, rates, carrier_rate, code_rate) == 0)
        return 0;
      item.record       = mgb_record_t'(bits);
      item.group        = group;
      item.channel      = channel;
      item.rates_known  = rates != 0;
      item.carrier_rate = carrier_rate;
      item.code_rate    = code_rate;
      return 1;
    endfunction

    function bit peek(mgb_ring_e ring, int position, output mgb_expect_t item);
      bit [511:0] bits;
      longint group;
      int channel, rates, carrier_rate, code_rate;
      if (mgbm_peek(handle, int'(ring), position, bits, group, channel, rates, carrier_rate,
                    code_rate) == 0)
        return 0;
      item.record       = mgb_record_t'(bits);
      item.group        = group;
      item.channel      = channel;
      item.rates_known  = rates != 0;
      item.carrier_rate = carrier_rate;
      item.code_rate    = code_rate;
      return 1;
    endfunction

    function bit remove(mgb_ring_e ring, int position);
      return mgbm_remove(handle, int'(ring), position) != 0;
    endfunction

    function int pending(mgb_ring_e ring);
      return mgbm_pending(handle, int'(ring));
    endfunction

    // LFSR states and counts after 'chip' steps from the initial states
    function void lfsr_for_chip(int signal, logic [31:0] init1, logic [31:0] init2,
                                int unsigned chip, output logic [31:0] state1,
                                output logic [31:0] state2, output logic [23:0] count1,
                                output logic [23:0] count2);
      int s1, s2, c1, c2;
      mgbm_lfsr_for_chip(handle, signal, init1, init2, chip, s1, s2, c1, c2);
      state1 = s1;
      state2 = s2;
      count1 = c1[23:0];
      count2 = c2[23:0];
    endfunction

    // fills a commit's LFSR fields for its code_index (chip code_index - 1 modulo L)
    function void fill_lfsr(inout mgb_commit_req_t req);
      int s1, s2, c1, c2;
      mgbm_lfsr_behind(handle, int'(req.cfg.signal), req.cfg.lfsr1_init, req.cfg.lfsr2_init,
                       int'(req.track.code_index), s1, s2, c1, c2);
      req.track.lfsr1_state = s1;
      req.track.lfsr2_state = s2;
      req.track.lfsr1_count = c1[23:0];
      req.track.lfsr2_count = c2[23:0];
    endfunction

    function mgb_model_channel_t channel(int index);
      mgb_model_channel_t v;
      int enabled, error, accumulating, generation, carrier_rate, code_index, code_frac;
      int code_rate, int_count, period_index, commit_pending, command_pending;
      longint phi;
      mgbm_channel(handle, index, enabled, error, accumulating, generation, phi, carrier_rate,
                   code_index, code_frac, code_rate, int_count, period_index, commit_pending,
                   command_pending);
      v.enabled = enabled[0];
      v.error = error[0];
      v.accumulating = accumulating[0];
      v.generation = generation[7:0];
      v.carrier_phase = phi;
      v.carrier_rate = carrier_rate;
      v.code_index = code_index[23:0];
      v.code_frac = code_frac;
      v.code_rate = code_rate;
      v.int_count = int_count[7:0];
      v.period_index = period_index[15:0];
      v.commit_pending = commit_pending[0];
      v.command_pending = command_pending[0];
      return v;
    endfunction

    function void clear_error(int index);
      mgbm_clear_error(handle, index);
    endfunction

    function longint unsigned next_block();
      return mgbm_next_block(handle);
    endfunction

    // loop profile words as the host wrote them
    function void set_profile(int profile, mgb_loop_profile_t words);
      mgbm_set_profile(handle, profile, 256'(words));
    endfunction

    // a loop-mode change at the block of the engine's "loop mode changed" event
    function void loop_mode_at(int channel, bit hw_loop, longint unsigned effective_block);
      mgbm_loop_mode_at(handle, channel, int'(hw_loop), effective_block);
    endfunction

    function bit hw_loop(int channel);
      return mgbm_hw_loop(handle, channel) != 0;
    endfunction

    function logic [63:0] loop_status(int channel);
      return mgbm_loop_status(handle, channel);
    endfunction

    // model warnings since the last call (an empty string when none)
    function string warnings();
      return mgbm_warnings(handle);
    endfunction
  endclass

  // ---------------------------------------------------------------- loop engine

  import "DPI-C" function chandle mgbl_new();
  import "DPI-C" function void mgbl_free(chandle handle);
  import "DPI-C" function void mgbl_reset(chandle handle);
  import "DPI-C" function void mgbl_set_profile(
    chandle handle,
    int profile,
    input bit [255:0] words
  );
  import "DPI-C" function int mgbl_item(
    chandle handle,
    int kind,
    int hw_loop,
    int profile,
    int int_periods,
    int carrier_rate,
    int code_rate,
    int ring,
    input bit [511:0] record,
    output bit [511:0] out_record,
    output int out_ring,
    output int has_command,
    output int cmd_channel,
    output int cmd_generation,
    output int cmd_has_command,
    output int cmd_carrier_rate,
    output int cmd_code_rate,
    output int cmd_align,
    output int cmd_int_count
  );
  import "DPI-C" function int mgbl_state_valid(
    chandle handle,
    int channel
  );
  import "DPI-C" function string mgbl_warnings(chandle handle);

  // What one loop-engine item gives
  typedef struct {
    bit            has_record;
    mgb_rec_item_t rec;
    bit            has_command;
    mgb_loop_cmd_t cmd;
  } mgb_loop_out_t;

  class mgb_loop_model;
    chandle handle;

    function new();
      handle = mgbl_new();
    endfunction

    // every channel's loop state unknown, as after a reset of the engine
    function void reset();
      mgbl_reset(handle);
    endfunction

    function void set_profile(int profile, mgb_loop_profile_t words);
      mgbl_set_profile(handle, profile, 256'(words));
    endfunction

    function mgb_loop_out_t item(mgb_loop_item_t in);
      mgb_loop_out_t out;
      bit [511:0] bits;
      int ring, has_command, channel, generation, has, carrier, code, align, count;
      out.has_record = mgbl_item(
          handle,
          int'(in.kind),
          int'(in.hw_loop),
          int'(in.profile),
          int'(in.int_periods),
          in.carrier_rate,
          in.code_rate,
          int'(in.rec.ring),
          512'(in.rec.record),
          bits,
          ring,
          has_command,
          channel,
          generation,
          has,
          carrier,
          code,
          align,
          count
      ) != 0;
      out.rec.ring = mgb_ring_e'(ring[1:0]);
      out.rec.record = mgb_record_t'(bits);
      out.has_command = has_command != 0;
      out.cmd.channel = channel[ChannelWidth-1:0];
      out.cmd.generation = generation[GenerationWidth-1:0];
      out.cmd.has_command = has[0];
      out.cmd.carrier_rate = carrier;
      out.cmd.code_rate = code;
      out.cmd.align = align[0];
      out.cmd.int_count = count[IntCountWidth-1:0];
      return out;
    endfunction

    function bit state_valid(int channel);
      return mgbl_state_valid(handle, channel) != 0;
    endfunction

    function string warnings();
      return mgbl_warnings(handle);
    endfunction
  endclass

endpackage
