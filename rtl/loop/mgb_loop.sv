// Loop engine: hardware tracking loops on the record path
//
// Items from the correlator are taken one at a time and in order. A dump of a hardware-loop
// channel runs the microprogram of mgb_loop_datapath over the channel's four state words,
// sends its NCO command 41 cycles after the accept and leaves as a record with the loop results.
// Loop-init items rewrite the state, measurements pick up the loop status and everything else
// passes through. The finished record waits in one output register, so backpressure holds
// the next item but never the command or the state writes.
module mgb_loop
  import mgb_pkg::*;
  import mgb_loop_pkg::*;
#(
    parameter mgb_cfg_t Cfg = MgbDefaultCfg,
    parameter type item_t = mgb_loop_item_t,
    parameter type rec_t = mgb_rec_item_t,
    parameter type cmd_t = mgb_loop_cmd_t,
    parameter type profile_t = mgb_loop_profile_t
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       item_valid_i,
    output logic                       item_ready_o,
    input  item_t                      item_i,
    input  profile_t [NumProfiles-1:0] profiles_i,
    output logic                       cmd_valid_o,
    output cmd_t                       cmd_o,
    output logic                       rec_valid_o,
    input  logic                       rec_ready_i,
    output rec_t                       rec_o,
    output logic                       idle_o
);

  // The state RAM always holds the full engine's 64 channels
  logic [31:0] unused_cfg;
  assign unused_cfg = Cfg.NumChannels;

  typedef enum logic [1:0] {
    KindPass = 2'd0,
    KindMeasure = 2'd1,
    KindInit = 2'd2,
    KindDump = 2'd3
  } kind_e;

  // Item intake
  logic active_q;
  logic busy_q;
  kind_e kind_q;
  logic [StepWidth-1:0] step_q;
  logic emitted_q;
  item_t item_q;
  loop_profile_fields_t profile_q;
  logic accept;
  logic finish;
  logic emit;
  logic out_free;
  kind_e kind_in;
  logic [StepWidth-1:0] last_step;
  logic [StepWidth-1:0] emit_step;
  logic record_kind;

  always_comb begin
    if (item_i.kind == LoopItemInit) begin
      kind_in = KindInit;
    end else if (item_i.hw_loop && item_i.rec.record.header.rec_type == RecDump) begin
      kind_in = KindDump;
    end else if (item_i.hw_loop && item_i.rec.record.header.rec_type == RecMeas) begin
      kind_in = KindMeasure;
    end else begin
      kind_in = KindPass;
    end
  end

  always_comb begin
    unique case (kind_q)
      KindDump: begin
        last_step = StepDumpLast;
        emit_step = StepDumpEmit;
      end
      KindInit: begin
        last_step = StepInitLast;
        emit_step = StepInitLast;
      end
      default: begin
        last_step = StepPassLast;
        emit_step = StepPassEmit;
      end
    endcase
  end

  assign record_kind = kind_q != KindInit;
  assign out_free = !rec_valid_o || rec_ready_i;
  assign emit = busy_q && record_kind && !emitted_q && (step_q >= emit_step) && out_free;
  assign finish = busy_q && (step_q == last_step) && (emitted_q || !record_kind);
  assign item_ready_o = active_q && (!busy_q || finish);
  assign accept = item_valid_i && item_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      busy_q <= 1'b0;
      kind_q <= KindPass;
      step_q <= '0;
      emitted_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
      if (accept) begin
        busy_q <= 1'b1;
        kind_q <= kind_in;
        step_q <= StepWidth'(1);
        emitted_q <= 1'b0;
      end else begin
        if (finish) begin
          busy_q <= 1'b0;
        end
        if (busy_q && step_q != last_step) begin
          step_q <= step_q + 1'b1;
        end
        if (emit) begin
          emitted_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      item_q <= item_i;
      profile_q <= decode_profile(profiles_i[item_i.profile]);
    end
  end

  // Dump program
  logic run;
  logic short_path;
  logic [StateWordWidth-1:0] rdata;
  logic [StateWordWidth-1:0] filter_word;
  logic [StateWordWidth-1:0] track_word;
  logic [StateWordWidth-1:0] power_word;
  logic [StateWordWidth-1:0] histogram_word;
  logic [47:0] results;
  logic has_command;
  logic [CarrierRateWidth-1:0] carrier_rate;
  logic [CodeRateWidth-1:0] code_rate;
  logic align;
  logic [IntCountWidth-1:0] int_count;

  assign run = busy_q && kind_q == KindDump;
  assign short_path = item_q.rec.record.header.flags[DumpFlagInvalid] ||
      item_q.rec.record.header.flags[DumpFlagTruncated];

  mgb_loop_datapath u_datapath (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .run_i         (run),
      .step_i        (step_q),
      .early_i       (item_q.rec.record.beat3),
      .prompt_i      (item_q.rec.record.beat4),
      .late_i        (item_q.rec.record.beat5),
      .period_index_i(item_q.rec.record.beat7[PeriodIndexWidth-1:0]),
      .short_i       (short_path),
      .int_periods_i (item_q.int_periods),
      .profile_i     (profile_q),
      .rdata_i       (rdata),
      .filter_o      (filter_word),
      .track_o       (track_word),
      .power_o       (power_word),
      .histogram_o   (histogram_word),
      .results_o     (results),
      .has_command_o (has_command),
      .carrier_rate_o(carrier_rate),
      .code_rate_o   (code_rate),
      .align_o       (align),
      .int_count_o   (int_count)
  );

  // State RAM
  logic ram_req;
  logic ram_we;
  logic [1:0] ram_word;
  logic [StateWordWidth-1:0] ram_wdata;
  loop_filter_t init_filter;

  always_comb begin
    init_filter = '0;
    init_filter.velocity = 64'($signed(item_q.carrier_rate)) <<< 16;
    init_filter.code_base = 64'(item_q.code_rate) << 16;
    init_filter.carrier_reference = item_q.carrier_rate;
  end

  always_comb begin
    ram_req = 1'b0;
    ram_we = 1'b0;
    ram_word = WordTrack;
    ram_wdata = '0;
    if (busy_q) begin
      unique case (kind_q)
        KindDump: begin
          unique case (step_q)
            StepReadTrack: begin
              ram_req  = 1'b1;
              ram_word = WordTrack;
            end
            StepReadFilter: begin
              ram_req  = 1'b1;
              ram_word = WordFilter;
            end
            StepReadPower: begin
              ram_req  = 1'b1;
              ram_word = WordPower;
            end
            StepReadHistogram: begin
              ram_req  = 1'b1;
              ram_word = WordHistogram;
            end
            StepWriteHistogram: begin
              ram_req = 1'b1;
              ram_we = 1'b1;
              ram_word = WordHistogram;
              ram_wdata = histogram_word;
            end
            StepWritePower: begin
              ram_req = 1'b1;
              ram_we = 1'b1;
              ram_word = WordPower;
              ram_wdata = power_word;
            end
            StepWriteFilter: begin
              ram_req = 1'b1;
              ram_we = 1'b1;
              ram_word = WordFilter;
              ram_wdata = filter_word;
            end
            StepWriteTrack: begin
              ram_req = 1'b1;
              ram_we = 1'b1;
              ram_word = WordTrack;
              ram_wdata = track_word;
            end
            default: ;
          endcase
        end
        KindMeasure: begin
          ram_req  = step_q == StepReadTrack;
          ram_word = WordTrack;
        end
        KindInit: begin
          ram_req = 1'b1;
          ram_we  = 1'b1;
          unique case (step_q)
            StepInitTrack: ram_word = WordTrack;
            StepInitPower: ram_word = WordPower;
            StepInitHistogram: ram_word = WordHistogram;
            default: begin
              ram_word  = WordFilter;
              ram_wdata = init_filter;
            end
          endcase
        end
        default: ;
      endcase
    end
  end

  mgb_ram_sp #(
      .Words(MaxChannels * StateWords),
      .Width(StateWordWidth)
  ) u_state (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i ({item_q.rec.record.header.channel, ram_word}),
      .wdata_i(ram_wdata),
      .rdata_o(rdata)
  );

  // Command
  logic cmd_valid_q;
  cmd_t cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
    end else begin
      cmd_valid_q <= run && step_q == StepCommand;
    end
  end

  always_ff @(posedge clk_i) begin
    if (run && step_q == StepCommand) begin
      cmd_q.channel <= item_q.rec.record.header.channel;
      cmd_q.generation <= item_q.rec.record.header.generation;
      cmd_q.has_command <= has_command;
      cmd_q.carrier_rate <= carrier_rate;
      cmd_q.code_rate <= code_rate;
      cmd_q.align <= align;
      cmd_q.int_count <= int_count;
    end
  end

  assign cmd_valid_o = cmd_valid_q;
  assign cmd_o = cmd_q;

  // Loop status of a measurement
  loop_track_t status_track;
  logic [63:0] status;

  assign status_track = rdata;

  always_comb begin
    status = '0;
    status[15:0] = status_track.cn0;
    status[16] = status_track.pll_lock;
    status[17] = status_track.code_lock;
    status[18] = status_track.bit_sync;
    status[19] = status_track.data_bit;
    status[20] = status_track.bit_valid;
    status[21] = status_track.prompt_valid;
    status[31:24] = status_track.bit_count;
    status[36:32] = status_track.bit_position;
    status[44:40] = status_track.bit_edge;
  end

  logic unused_status;
  assign unused_status = ^{status_track.reserved, status_track.next_length, status_track.cross_sum,
                           status_track.dot_sum, status_track.fll_count, status_track.bit_sum,
                           status_track.bit_bad,
                           status_track.period_valid, status_track.last_period,
                           status_track.prompt_q, status_track.prompt_i, item_q.kind,
                           item_q.hw_loop, item_q.profile};

  // Record out
  logic out_valid_q;
  rec_t out_q;
  rec_t record;

  always_comb begin
    record = item_q.rec;
    unique case (kind_q)
      KindDump: record.record.beat7[63:PeriodIndexWidth] = results;
      KindMeasure: record.record.beat6 = status;
      default: begin
        if (item_q.rec.record.header.rec_type == RecDump) begin
          record.record.beat7[63:PeriodIndexWidth] = '0;
        end
        if (item_q.rec.record.header.rec_type == RecMeas) begin
          record.record.beat6 = '0;
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (emit) begin
      out_valid_q <= 1'b1;
    end else if (rec_ready_i) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (emit) begin
      out_q <= record;
    end
  end

  assign rec_valid_o = out_valid_q;
  assign rec_o = out_q;
  assign idle_o = !busy_q && !out_valid_q && !cmd_valid_q;

`ifndef SYNTHESIS
  // Assertions
  logic dump_accept;
  logic record_accept;
  logic [1:0] records_owed_q;

  assign dump_accept   = accept && kind_in == KindDump;
  assign record_accept = accept && kind_in != KindInit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      records_owed_q <= '0;
    end else begin
      records_owed_q <= records_owed_q + 2'(record_accept) - 2'(rec_valid_o && rec_ready_i);
    end
  end

  // Accepted dumps, traced to their command
  localparam int unsigned CommandDelay = 41;

  typedef struct packed {
    logic                       valid;
    logic [ChannelWidth-1:0]    channel;
    logic [GenerationWidth-1:0] generation;
  } dump_trace_t;

  dump_trace_t [CommandDelay-1:0] trace_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trace_q <= '0;
    end else begin
      trace_q[0] <= '{
          valid: dump_accept,
          channel: item_i.rec.record.header.channel,
          generation: item_i.rec.record.header.generation
      };
      for (int i = 1; i < CommandDelay; i++) begin
        trace_q[i] <= trace_q[i-1];
      end
    end
  end

  // One command per hardware-loop dump, in order, exactly CommandDelay cycles after its accept
  // (the budget is 48), with its channel and generation
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmd_valid_o == trace_q[CommandDelay-1].valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid_o |->
                   cmd_o.generation == trace_q[CommandDelay-1].generation &&
                   cmd_o.channel == trace_q[CommandDelay-1].channel);

  // One record per record item, in order, held under backpressure
  assert property (@(posedge clk_i) disable iff (!rst_ni) records_owed_q <= 2'd2);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid_o |-> records_owed_q != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rec_valid_o && !rec_ready_i |=>
                   rec_valid_o && $stable(
      rec_o
  ));

  // Items are taken one at a time, and nothing while in reset
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |=> busy_q);
  assert property (@(posedge clk_i) item_ready_o |-> rst_ni);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {item_ready_o, cmd_valid_o, rec_valid_o, idle_o}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) item_valid_i |-> !$isunknown(
      item_i.kind
  ));
`endif

endmodule
