// Search sequencer of the acquisition engine
//
// Runs a standard search as code, then Doppler bin, then block. Each code
// starts with its replica frame, and the bins and blocks follow as signal
// frames through the mixer, back to back. The next code's replica is
// prepared while the mixer streams, and its frame starts once the mixer has
// drained. A segment search runs one code as segment, bin, block, and every
// signal frame follows a replica frame of its own slice, whose start phase
// is stepped here one modular add at a time. A tag for every frame goes into
// the FFT tag queue in issue order.
module mgb_acq_seq
  import mgb_pkg::*;
  import mgb_acq_pkg::*;
#(
    parameter mgb_pkg::mgb_cfg_t Cfg          = mgb_pkg::MgbDefaultCfg,
    parameter type               signal_t     = mgb_pkg::mgb_signal_t,
    parameter type               code_t       = mgb_acq_pkg::mgb_acq_code_t,
    parameter type               search_cfg_t = mgb_acq_pkg::mgb_acq_search_cfg_t,
    parameter type               tag_t        = mgb_acq_pkg::mgb_acq_tag_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic        start_i,
    input logic        abort_i,
    input search_cfg_t cfg_i,

    input  signal_t [ Cfg.NumSignals-1:0] signals_i,
    input  logic    [ CodeIndexWidth-1:0] start_length_i,
    output logic    [CodeNumberWidth-1:0] code_index_o,
    input  code_t                         code_i,

    output logic                          replica_setup_o,
    output logic    [  CodeRateWidth-1:0] replica_rate_o,
    output logic    [DecimationWidth-1:0] replica_decimation_o,
    input  logic                          replica_ready_i,
    input  logic    [  CodeFracWidth-1:0] replica_step_i,
    output logic                          replica_prepare_o,
    output signal_t                       replica_signal_o,
    output code_t                         replica_code_o,
    output logic                          replica_segmented_o,
    output logic    [ CodeIndexWidth-1:0] replica_index_o,
    output logic    [  CodeFracWidth-1:0] replica_frac_o,
    input  logic                          replica_prepared_i,
    output logic                          replica_start_o,
    input  logic                          replica_idle_i,

    output logic                       mixer_valid_o,
    input  logic                       mixer_ready_i,
    output logic [MixerPhaseWidth-1:0] mixer_frequency_o,
    output logic [  AcqBlockWidth-1:0] mixer_block_o,
    input  logic                       mixer_idle_i,

    output logic tag_valid_o,
    output tag_t tag_o,

    input logic replica_done_i,
    input logic signal_done_i,
    input logic pipeline_idle_i,
    input logic result_valid_i,

    output logic                      busy_o,
    output logic                      end_o,
    output logic                      aborted_o,
    output logic [CodeCountWidth-1:0] codes_done_o,
    output logic [              31:0] cycles_o
);

  localparam int unsigned InFlightWidth = 3;
  localparam int unsigned IndexSumWidth = CodeIndexWidth + 1;
  localparam int unsigned HalfShift = 10;
  localparam int unsigned FullShift = 11;

  typedef enum logic [2:0] {
    StateIdle    = 3'd0,
    StateSetup   = 3'd1,
    StatePrepare = 3'd2,
    StateReplica = 3'd3,
    StateSignal  = 3'd4,
    StateDrain   = 3'd5,
    StateEnd     = 3'd6
  } state_e;

  // Slice phase steps: 1,024 D R, 2,048 D R and D R
  typedef enum logic [1:0] {
    StepHalf = 2'd0,
    StepFull = 2'd1,
    StepOne  = 2'd2
  } step_e;

  typedef enum logic [1:0] {
    WindowIdle   = 2'd0,
    WindowAdd    = 2'd1,
    WindowCarry  = 2'd2,
    WindowReduce = 2'd3
  } window_state_e;

  state_e state_q;
  search_cfg_t cfg_q;
  logic [CodeNumberWidth-1:0] code_q;
  logic [SegmentWidth-1:0] segment_q;
  logic [BinWidth-1:0] bin_q;
  logic [AcqBlockWidth-1:0] block_q;
  logic [MixerPhaseWidth-1:0] frequency_q;
  logic prepare_sent_q;
  logic aborted_q;
  logic [InFlightWidth-1:0] in_flight_q;
  logic [CodeCountWidth-1:0] codes_done_q;
  logic [31:0] cycles_q;

  logic last_code;
  logic last_segment;
  logic last_bin;
  logic last_block;
  logic replica_go;
  logic mixer_take;
  logic window_busy;

  assign last_code = (CodeCountWidth'(code_q) == cfg_q.codes - 1'b1);
  assign last_segment = (segment_q == cfg_q.segments - 1'b1);
  assign last_bin = (BinCountWidth'(bin_q) == cfg_q.bin_count - 1'b1);
  assign last_block = (block_q == '1);

  assign replica_go = (state_q == StateReplica) && replica_prepared_i && replica_idle_i &&
      mixer_idle_i && !aborted_q;
  assign mixer_take = mixer_valid_o && mixer_ready_i;

  // Slice phase of a segment search. The base is the phase of block 0 of
  // the current segment, and the slice that of the next replica frame.
  window_state_e window_state_q;
  step_e step_kind_q;
  logic second_step_q;
  logic to_base_q;
  logic [CodeFracWidth-1:0] step_q;
  logic [CodeIndexWidth-1:0] length_q;
  logic [CodeIndexWidth-1:0] base_index_q;
  logic [CodeFracWidth-1:0] base_frac_q;
  logic [CodeIndexWidth-1:0] slice_index_q;
  logic [CodeFracWidth-1:0] slice_frac_q;
  logic [CodeIndexWidth-1:0] acc_index_q;
  logic [CodeFracWidth-1:0] acc_frac_q;
  logic [IndexSumWidth-1:0] sum_index_q;
  logic sum_carry_q;
  logic [FullShift-1:0] step_chips;
  logic [CodeFracWidth-1:0] step_frac;
  logic [CodeFracWidth:0] frac_sum;
  logic [IndexSumWidth:0] reduced;
  logic window_first;
  logic window_block;
  logic window_bin;
  logic window_segment;

  always_comb begin
    unique case (step_kind_q)
      StepHalf: begin
        step_chips = FullShift'(step_q[CodeFracWidth-1:CodeFracWidth-HalfShift]);
        step_frac  = {step_q[CodeFracWidth-HalfShift-1:0], HalfShift'(0)};
      end
      StepFull: begin
        step_chips = step_q[CodeFracWidth-1:CodeFracWidth-FullShift];
        step_frac  = {step_q[CodeFracWidth-FullShift-1:0], FullShift'(0)};
      end
      default: begin
        step_chips = '0;
        step_frac  = step_q;
      end
    endcase
  end

  assign frac_sum = {1'b0, acc_frac_q} + {1'b0, step_frac};
  assign reduced = {1'b0, sum_index_q} - (IndexSumWidth + 1)'(length_q);

  assign window_first = (state_q == StateSetup) && replica_ready_i && cfg_q.segmented;
  assign window_block = (state_q == StateSignal) && mixer_take && cfg_q.segmented && !last_block;
  assign window_bin = (state_q == StateSignal) && mixer_take && cfg_q.segmented && last_block &&
      !last_bin;
  assign window_segment = (state_q == StateSignal) && mixer_take && cfg_q.segmented &&
      last_block && last_bin && !last_segment;
  assign window_busy = (window_state_q != WindowIdle);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_state_q <= WindowIdle;
      step_kind_q    <= StepHalf;
      second_step_q  <= 1'b0;
      to_base_q      <= 1'b0;
      step_q         <= '0;
      length_q       <= '0;
      base_index_q   <= '0;
      base_frac_q    <= '0;
      slice_index_q  <= '0;
      slice_frac_q   <= '0;
      acc_index_q    <= '0;
      acc_frac_q     <= '0;
      sum_index_q    <= '0;
      sum_carry_q    <= 1'b0;
    end else begin
      unique case (window_state_q)
        WindowIdle: begin
          if (window_first) begin
            window_state_q <= WindowAdd;
            step_kind_q    <= StepHalf;
            second_step_q  <= 1'b0;
            to_base_q      <= 1'b1;
            step_q         <= replica_step_i;
            acc_index_q    <= cfg_q.window_index;
            acc_frac_q     <= cfg_q.window_frac;
          end
          if (window_block) begin
            window_state_q <= WindowAdd;
            step_kind_q    <= StepFull;
            second_step_q  <= 1'b0;
            to_base_q      <= 1'b0;
            acc_index_q    <= slice_index_q;
            acc_frac_q     <= slice_frac_q;
          end
          if (window_bin) begin
            slice_index_q <= base_index_q;
            slice_frac_q  <= base_frac_q;
          end
          if (window_segment) begin
            window_state_q <= WindowAdd;
            step_kind_q    <= StepHalf;
            second_step_q  <= 1'b1;
            to_base_q      <= 1'b1;
            acc_index_q    <= base_index_q;
            acc_frac_q     <= base_frac_q;
          end
        end
        WindowAdd: begin
          window_state_q <= WindowCarry;
          acc_frac_q     <= frac_sum[CodeFracWidth-1:0];
          sum_carry_q    <= frac_sum[CodeFracWidth];
          sum_index_q    <= IndexSumWidth'(acc_index_q) + IndexSumWidth'(step_chips);
        end
        WindowCarry: begin
          window_state_q <= WindowReduce;
          sum_index_q    <= sum_index_q + IndexSumWidth'(sum_carry_q);
        end
        default: begin
          acc_index_q <= reduced[IndexSumWidth] ? CodeIndexWidth'(sum_index_q) :
              CodeIndexWidth'(reduced);
          if (second_step_q) begin
            window_state_q <= WindowAdd;
            step_kind_q    <= StepOne;
            second_step_q  <= 1'b0;
          end else begin
            window_state_q <= WindowIdle;
          end
        end
      endcase

      // The length is the copy that the START's check saw
      if ((state_q == StateIdle) && start_i) begin
        length_q      <= start_length_i;
        slice_index_q <= '0;
      end

      // The last reduce writes the slice, and the base with it
      if ((window_state_q == WindowReduce) && !second_step_q) begin
        slice_index_q <= reduced[IndexSumWidth] ? CodeIndexWidth'(sum_index_q) :
            CodeIndexWidth'(reduced);
        slice_frac_q <= acc_frac_q;
        if (to_base_q) begin
          base_index_q <= reduced[IndexSumWidth] ? CodeIndexWidth'(sum_index_q) :
              CodeIndexWidth'(reduced);
          base_frac_q <= acc_frac_q;
        end
      end
      if (abort_i) begin
        window_state_q <= WindowIdle;
      end
    end
  end

  // Replica control
  assign code_index_o = code_q;
  assign replica_setup_o = (state_q == StateIdle) && start_i;
  assign replica_rate_o = cfg_i.rate;
  assign replica_decimation_o = cfg_i.decimation;
  assign replica_prepare_o = (state_q == StatePrepare) && !prepare_sent_q && !aborted_q &&
      !window_busy;
  // A segment slice wraps at the sequencer's copy of the length, so a later
  // signal-table write cannot move it off the checked code.
  always_comb begin
    replica_signal_o = signals_i[code_i.signal];
    if (cfg_q.segmented) begin
      replica_signal_o.code_length = length_q;
      replica_signal_o.mem_code    = 1'b1;
    end
  end
  assign replica_code_o = code_i;
  assign replica_segmented_o = cfg_q.segmented;
  assign replica_index_o = cfg_q.segmented ? slice_index_q : '0;
  assign replica_frac_o = cfg_q.segmented ? slice_frac_q : '0;
  assign replica_start_o = replica_go;

  // Mixer commands
  assign mixer_valid_o = (state_q == StateSignal) && replica_idle_i && !aborted_q;
  assign mixer_frequency_o = frequency_q;
  assign mixer_block_o = block_q;

  // Tags in frame order. A replica frame is marked first when it is the
  // first of its code, which lets the product collect the replica overflow
  // over the slices of a segment search.
  logic replica_first;

  assign replica_first = !cfg_q.segmented ||
      ((segment_q == '0) && (bin_q == '0) && (block_q == '0));

  assign tag_valid_o = replica_go || mixer_take;
  always_comb begin
    tag_o            = '0;
    tag_o.replica    = replica_go;
    tag_o.segmented  = cfg_q.segmented;
    tag_o.segment    = segment_q;
    tag_o.code       = code_q;
    tag_o.bin        = replica_go ? '0 : bin_q;
    tag_o.block      = replica_go ? '0 : block_q;
    tag_o.code_first = replica_go ? replica_first : (segment_q == '0) && (bin_q == '0);
    tag_o.code_last  = !replica_go && last_bin && (!cfg_q.segmented || last_segment);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= StateIdle;
      cfg_q          <= '0;
      code_q         <= '0;
      segment_q      <= '0;
      bin_q          <= '0;
      block_q        <= '0;
      frequency_q    <= '0;
      prepare_sent_q <= 1'b0;
      aborted_q      <= 1'b0;
    end else begin
      unique case (state_q)
        StateIdle: begin
          if (start_i) begin
            state_q     <= StateSetup;
            cfg_q       <= cfg_i;
            code_q      <= '0;
            segment_q   <= '0;
            bin_q       <= '0;
            block_q     <= '0;
            frequency_q <= cfg_i.first_bin;
            aborted_q   <= 1'b0;
          end
        end
        StateSetup: begin
          if (replica_ready_i) begin
            state_q        <= StatePrepare;
            prepare_sent_q <= 1'b0;
          end
        end
        StatePrepare: begin
          if (replica_prepare_o) begin
            prepare_sent_q <= 1'b1;
          end
          if (prepare_sent_q) begin
            state_q <= StateReplica;
          end
        end
        StateReplica: begin
          if (replica_go) begin
            state_q <= StateSignal;
            if (!cfg_q.segmented) begin
              bin_q       <= '0;
              block_q     <= '0;
              frequency_q <= cfg_q.first_bin;
            end
          end
        end
        StateSignal: begin
          if (mixer_take) begin
            block_q <= block_q + 1'b1;
            if (cfg_q.segmented) begin
              state_q        <= StatePrepare;
              prepare_sent_q <= 1'b0;
            end
            if (last_block) begin
              bin_q       <= bin_q + 1'b1;
              frequency_q <= frequency_q + cfg_q.bin_step;
              if (last_bin) begin
                if (cfg_q.segmented) begin
                  bin_q       <= '0;
                  frequency_q <= cfg_q.first_bin;
                  segment_q   <= segment_q + 1'b1;
                  if (last_segment) begin
                    state_q <= StateDrain;
                  end
                end else if (last_code) begin
                  state_q <= StateDrain;
                end else begin
                  state_q        <= StatePrepare;
                  prepare_sent_q <= 1'b0;
                  code_q         <= code_q + 1'b1;
                end
              end
            end
          end
        end
        StateDrain: begin
          if ((in_flight_q == '0) && pipeline_idle_i) begin
            state_q <= StateEnd;
          end
        end
        default: begin
          state_q <= StateIdle;
        end
      endcase
      if (abort_i && (state_q != StateIdle) && (state_q != StateEnd)) begin
        aborted_q <= 1'b1;
        state_q   <= StateDrain;
      end
    end
  end

  // Frames in flight, from tag to the end of the sums or the spectrum write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
    end else begin
      in_flight_q <= in_flight_q + InFlightWidth'(tag_valid_o) - InFlightWidth'(replica_done_i) -
          InFlightWidth'(signal_done_i);
    end
  end

  // Progress
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      codes_done_q <= '0;
      cycles_q     <= '0;
    end else begin
      if ((state_q == StateIdle) && start_i) begin
        codes_done_q <= '0;
        cycles_q     <= '0;
      end else begin
        if (result_valid_i) begin
          codes_done_q <= codes_done_q + 1'b1;
        end
        if ((state_q != StateIdle) && (state_q != StateEnd) && (cycles_q != '1)) begin
          cycles_q <= cycles_q + 1'b1;
        end
      end
    end
  end

  logic unused_cfg;
  assign unused_cfg = ^{cfg_q.rate, cfg_q.decimation};

  assign busy_o = (state_q != StateIdle);
  assign end_o = (state_q == StateEnd);
  assign aborted_o = aborted_q;
  assign codes_done_o = codes_done_q;
  assign cycles_o = cycles_q;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({start_i, abort_i}));
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == StateIdle);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i |-> (cfg_i.codes != '0) && (cfg_i.bin_count != '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_i && cfg_i.segmented |-> (cfg_i.codes == CodeCountWidth'(1)) &&
      (cfg_i.segments != '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      mixer_valid_o && !mixer_ready_i |=> mixer_valid_o || aborted_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (replica_done_i || signal_done_i) |-> (in_flight_q != '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight_q != '1);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(replica_go && mixer_take));
  // The slice phase stays inside the code, one subtraction reduces every
  // sum, and no step starts while one runs.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_q.segmented && (state_q != StateIdle) && (state_q != StateSetup) |->
      slice_index_q < length_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (window_first || window_block || window_bin || window_segment) |-> !window_busy);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      window_state_q == WindowReduce |-> sum_index_q < {length_q, 1'b0});
`endif

endmodule
