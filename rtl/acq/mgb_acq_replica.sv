// Replica generator of the acquisition engine
//
// Makes one code frame of 2,048 points at one point per cycle, each point
// the sum of the chip signs of the D full-rate samples that a capture point
// spans. Chips come from the two LFSRs of the signal table or from code
// memory words read before the frame starts. The generator holds the chip
// at the current phase and the one after it, so a point is
// w c0 + (D - w) c1 with w found by comparing the fraction against the
// multiples R to (D - 1) R, which are formed once per search. A segment
// slice starts at any phase of a memory code and ends after 1,024 points,
// and the rest of its frame is zeros. Points of a small D are shifted up by
// 2^e, so the code spectrum sits as far above the rounding as at D = 20.
module mgb_acq_replica
  import mgb_pkg::*;
  import mgb_acq_pkg::*;
  import mgb_acq_fft_pkg::*;
#(
    parameter type signal_t     = mgb_pkg::mgb_signal_t,
    parameter type code_t       = mgb_acq_pkg::mgb_acq_code_t,
    parameter type cm_acq_req_t = mgb_pkg::mgb_cm_acq_req_t,
    parameter type cm_acq_rsp_t = mgb_pkg::mgb_cm_acq_rsp_t,
    parameter type req_t        = mgb_acq_fft_pkg::mgb_fft_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                       setup_i,
    input  logic [  CodeRateWidth-1:0] rate_i,
    input  logic [DecimationWidth-1:0] decimation_i,
    output logic                       ready_o,
    output logic [  CodeFracWidth-1:0] step_o,

    input  logic                         prepare_i,
    input  signal_t                      signal_i,
    input  code_t                        code_i,
    input  logic                         segmented_i,
    input  logic    [CodeIndexWidth-1:0] start_index_i,
    input  logic    [ CodeFracWidth-1:0] start_frac_i,
    output logic                         prepared_o,

    input logic start_i,
    input logic abort_i,

    output logic        cm_req_valid_o,
    input  logic        cm_req_ready_i,
    output cm_acq_req_t cm_req_o,
    input  logic        cm_rsp_valid_i,
    input  cm_acq_rsp_t cm_rsp_i,

    output logic out_valid_o,
    output req_t out_o,
    output logic idle_o
);

  localparam int unsigned FracWidth = CodeRateWidth;
  localparam int unsigned MultipleAccWidth = FracWidth + DecimationWidth;
  localparam int unsigned ChipWidth = CodeIndexWidth;
  localparam int unsigned WordBitWidth = 8;
  localparam int unsigned PointValueWidth = DecimationWidth + 2;
  localparam int unsigned GainWidth = 3;
  localparam int unsigned GainLimit = 20;

  typedef logic [MultipleWidth-1:0] multiple_t;
  typedef logic signed [PointValueWidth-1:0] point_value_t;

  // Multiples of the rate, once per search
  logic setup_busy_q;
  logic ready_q;
  logic [DecimationWidth-1:0] setup_step_q;
  logic [DecimationWidth-1:0] decimation_q;
  logic [CodeRateWidth-1:0] rate_q;
  logic [MultipleAccWidth-1:0] multiple_acc_q;
  multiple_t multiples_q[ThermometerWidth+1];
  logic [FracWidth-1:0] point_step_q;
  logic [GainWidth-1:0] gain_q;

  // Largest e with D 2^e at most GainLimit, so no C/A replica frame sees more
  // than the D = 20 level and its spectrum still fits the replica mask.
  function automatic logic [GainWidth-1:0] replica_gain(
      input logic [DecimationWidth-1:0] decimation);
    logic [GainWidth-1:0] gain;
    if (decimation <= DecimationWidth'(GainLimit >> 4)) begin
      gain = GainWidth'(4);
    end else if (decimation <= DecimationWidth'(GainLimit >> 3)) begin
      gain = GainWidth'(3);
    end else if (decimation <= DecimationWidth'(GainLimit >> 2)) begin
      gain = GainWidth'(2);
    end else if (decimation <= DecimationWidth'(GainLimit >> 1)) begin
      gain = GainWidth'(1);
    end else begin
      gain = '0;
    end
    replica_gain = gain;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_busy_q   <= 1'b0;
      ready_q        <= 1'b0;
      setup_step_q   <= '0;
      decimation_q   <= '0;
      rate_q         <= '0;
      multiple_acc_q <= '0;
      point_step_q   <= '0;
      gain_q         <= '0;
    end else begin
      if (setup_i) begin
        setup_busy_q   <= 1'b1;
        ready_q        <= 1'b0;
        setup_step_q   <= '0;
        decimation_q   <= decimation_i;
        gain_q         <= replica_gain(decimation_i);
        rate_q         <= rate_i;
        multiple_acc_q <= '0;
      end else if (setup_busy_q) begin
        multiple_acc_q <= multiple_acc_q + MultipleAccWidth'(rate_q);
        setup_step_q   <= setup_step_q + 1'b1;
        if (setup_step_q == decimation_q) begin
          point_step_q <= multiple_acc_q[FracWidth-1:0];
        end
        if (setup_step_q == DecimationWidth'(ThermometerWidth + 1)) begin
          setup_busy_q <= 1'b0;
          ready_q      <= 1'b1;
        end
      end
    end
  end

  // Step s of the setup holds s R in the accumulator, saturated to 33 bits.
  always_ff @(posedge clk_i) begin
    if (setup_busy_q && (32'(setup_step_q) <= ThermometerWidth)) begin
      multiples_q[setup_step_q] <= (multiple_acc_q[MultipleAccWidth-1:MultipleWidth] != '0) ?
          '1 : multiple_acc_q[MultipleWidth-1:0];
    end
  end

  // Code of the next frame
  logic mem_code_q;
  logic [ChipWidth-1:0] length_less_q;
  logic [LfsrLengthWidth-1:0] length1_q;
  logic [LfsrLengthWidth-1:0] length2_q;
  logic [LfsrWidth-1:0] taps1_q;
  logic [LfsrWidth-1:0] taps2_q;
  logic [LfsrCountWidth-1:0] reload1_q;
  logic [LfsrCountWidth-1:0] reload2_q;
  logic [LfsrWidth-1:0] init1_q;
  logic [LfsrWidth-1:0] init2_q;
  logic [CodeMemAddrWidth-1:0] mem_base_q;
  logic [ChipWidth-WordBitWidth-1:0] last_word_q;
  logic segmented_q;
  logic [WordBitWidth-1:0] start_bit_q;
  logic [ChipWidth-1:0] start_remaining_q;
  logic [FracWidth-1:0] start_frac_q;
  logic [FracWidth:0] start_sum_q;

  function automatic logic [LfsrWidth-1:0] length_mask(input logic [LfsrLengthWidth-1:0] length);
    logic [LfsrWidth-1:0] mask;
    for (int b = 0; b < LfsrWidth; b++) begin
      mask[b] = (b < 32'(length));
    end
    length_mask = mask;
  endfunction

  function automatic logic [ChipWidth-WordBitWidth-1:0] last_word(
      input logic [ChipWidth-1:0] length);
    last_word = (ChipWidth - WordBitWidth)'((length - 1'b1) >> WordBitWidth);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_code_q        <= 1'b0;
      length_less_q     <= '0;
      length1_q         <= '0;
      length2_q         <= '0;
      taps1_q           <= '0;
      taps2_q           <= '0;
      reload1_q         <= '0;
      reload2_q         <= '0;
      init1_q           <= '0;
      init2_q           <= '0;
      mem_base_q        <= '0;
      last_word_q       <= '0;
      segmented_q       <= 1'b0;
      start_bit_q       <= '0;
      start_remaining_q <= '0;
      start_frac_q      <= '0;
      start_sum_q       <= '0;
    end else if (prepare_i) begin
      mem_code_q        <= signal_i.mem_code;
      length_less_q     <= signal_i.code_length - 1'b1;
      length1_q         <= signal_i.lfsr1_length;
      length2_q         <= signal_i.lfsr2_length;
      taps1_q           <= signal_i.lfsr1_taps & length_mask(signal_i.lfsr1_length);
      taps2_q           <= signal_i.lfsr2_taps & length_mask(signal_i.lfsr2_length);
      reload1_q         <= signal_i.lfsr1_reload;
      reload2_q         <= signal_i.lfsr2_reload;
      init1_q           <= code_i.lfsr1_init;
      init2_q           <= code_i.lfsr2_init;
      mem_base_q        <= code_i.mem_base;
      last_word_q       <= last_word(signal_i.code_length);
      segmented_q       <= segmented_i;
      start_bit_q       <= start_index_i[WordBitWidth-1:0];
      start_remaining_q <= signal_i.code_length - 1'b1 - start_index_i;
      start_frac_q      <= start_frac_i;
      start_sum_q       <= {1'b0, start_frac_i} + {1'b0, point_step_q};
    end
  end

  // Code-memory words in the order the frame uses them
  logic fetching_q;
  logic prepared_q;
  logic prime_q;
  logic [ReplicaEntryWidth-1:0] request_count_q;
  logic [ReplicaEntryWidth-1:0] response_count_q;
  logic [ChipWidth-WordBitWidth-1:0] word_offset_q;
  logic [CodeMemWordWidth-1:0] words_q[ReplicaWords];

  assign cm_req_valid_o = fetching_q && (request_count_q != ReplicaEntryWidth'(ReplicaWords));
  assign cm_req_o.addr  = mem_base_q + CodeMemAddrWidth'(word_offset_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetching_q       <= 1'b0;
      request_count_q  <= '0;
      response_count_q <= '0;
      word_offset_q    <= '0;
    end else begin
      if (prepare_i) begin
        fetching_q       <= signal_i.mem_code;
        request_count_q  <= '0;
        response_count_q <= '0;
        word_offset_q    <= start_index_i[ChipWidth-1:WordBitWidth];
      end else begin
        if (cm_req_valid_o && cm_req_ready_i) begin
          request_count_q <= request_count_q + 1'b1;
          word_offset_q   <= (word_offset_q == last_word_q) ? '0 : word_offset_q + 1'b1;
        end
        if (cm_rsp_valid_i && fetching_q) begin
          response_count_q <= response_count_q + 1'b1;
          if (response_count_q == ReplicaEntryWidth'(ReplicaWords - 1)) begin
            fetching_q <= 1'b0;
          end
        end
      end
      if (abort_i) begin
        fetching_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cm_rsp_valid_i && fetching_q) begin
      words_q[response_count_q] <= cm_rsp_i.rdata;
    end
  end

  // Chip state: the chip at the current phase and the state of the next one
  logic chip_q;
  logic [LfsrWidth-1:0] state1_q;
  logic [LfsrWidth-1:0] state2_q;
  logic [LfsrCountWidth-1:0] left1_q;
  logic [LfsrCountWidth-1:0] left2_q;
  logic [ChipWidth-1:0] remaining_q;
  logic [ReplicaEntryWidth-1:0] entry_q;
  logic [WordBitWidth-1:0] bit_q;

  function automatic logic lfsr_out(input logic [LfsrWidth-1:0] state,
                                    input logic [LfsrLengthWidth-1:0] length);
    logic chip;
    if (length == '0) begin
      chip = 1'b0;
    end else begin
      chip = state[5'(length-1'b1)];
    end
    lfsr_out = chip;
  endfunction

  logic next_chip;
  logic period_end;
  logic reload1;
  logic reload2;
  logic [LfsrWidth-1:0] shifted1;
  logic [LfsrWidth-1:0] shifted2;
  logic [CodeMemWordWidth-1:0] entry_word;

  assign entry_word = words_q[entry_q];
  assign next_chip = mem_code_q ? entry_word[bit_q] : (lfsr_out(
      state1_q, length1_q
  ) ^ lfsr_out(
      state2_q, length2_q
  ));
  assign period_end = (remaining_q == '0);
  assign reload1 = (reload1_q != '0) && (left1_q == LfsrCountWidth'(1));
  assign reload2 = (reload2_q != '0) && (left2_q == LfsrCountWidth'(1));
  assign shifted1 = {state1_q[LfsrWidth-2:0], ^(state1_q & taps1_q)};
  assign shifted2 = {state2_q[LfsrWidth-2:0], ^(state2_q & taps2_q)};

  // Phase of the current point. The sum for the next point is registered
  // one point ahead, so the chip advance comes straight from a flop instead
  // of the end of a 32-bit carry chain.
  logic streaming_q;
  logic [AcqPointWidth-1:0] point_q;
  logic [FracWidth-1:0] frac_q;
  logic [FracWidth:0] frac_sum_q;
  logic advance;
  logic load_chips;

  assign advance = (streaming_q && frac_sum_q[FracWidth]) || prime_q;
  assign load_chips = start_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chip_q      <= 1'b0;
      state1_q    <= '0;
      state2_q    <= '0;
      left1_q     <= '0;
      left2_q     <= '0;
      remaining_q <= '0;
      entry_q     <= '0;
      bit_q       <= '0;
    end else if (load_chips) begin
      state1_q    <= init1_q;
      state2_q    <= init2_q;
      left1_q     <= reload1_q;
      left2_q     <= reload2_q;
      remaining_q <= start_remaining_q;
      entry_q     <= '0;
      bit_q       <= start_bit_q;
    end else if (advance) begin
      chip_q <= next_chip;
      if (period_end) begin
        state1_q    <= init1_q;
        state2_q    <= init2_q;
        left1_q     <= reload1_q;
        left2_q     <= reload2_q;
        remaining_q <= length_less_q;
      end else begin
        state1_q    <= reload1 ? init1_q : shifted1;
        state2_q    <= reload2 ? init2_q : shifted2;
        left1_q     <= reload1 ? reload1_q : left1_q - 1'b1;
        left2_q     <= reload2 ? reload2_q : left2_q - 1'b1;
        remaining_q <= remaining_q - 1'b1;
      end
      if (period_end || (bit_q == '1)) begin
        if (entry_q != ReplicaEntryWidth'(ReplicaWords - 1)) begin
          entry_q <= entry_q + 1'b1;
        end
        bit_q <= '0;
      end else begin
        bit_q <= bit_q + 1'b1;
      end
    end
  end

  // A start loads chip 0 as the next chip, and one priming advance moves it
  // to the current chip before the first point.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prepared_q  <= 1'b0;
      prime_q     <= 1'b0;
      streaming_q <= 1'b0;
      point_q     <= '0;
      frac_q      <= '0;
      frac_sum_q  <= '0;
    end else begin
      prime_q <= start_i;
      if (prepare_i) begin
        prepared_q <= !signal_i.mem_code;
      end else if (fetching_q && cm_rsp_valid_i &&
                   (response_count_q == ReplicaEntryWidth'(ReplicaWords - 1))) begin
        prepared_q <= 1'b1;
      end
      if (start_i) begin
        prepared_q <= 1'b0;
        frac_q     <= start_frac_q;
        frac_sum_q <= start_sum_q;
        point_q    <= '0;
      end
      if (prime_q) begin
        streaming_q <= 1'b1;
      end else if (streaming_q) begin
        frac_q     <= frac_sum_q[FracWidth-1:0];
        frac_sum_q <= {1'b0, frac_sum_q[FracWidth-1:0]} + {1'b0, point_step_q};
        point_q    <= point_q + 1'b1;
        if (point_q == AcqPointWidth'(AcqPoints - 1)) begin
          streaming_q <= 1'b0;
        end
      end
      if (abort_i) begin
        prepared_q <= 1'b0;
      end
    end
  end

  // Stage 1: which of the D samples still sit on the current chip
  logic s1_valid_q;
  logic s1_first_q;
  logic s1_zero_q;
  logic s1_chip0_q;
  logic s1_chip1_q;
  logic [ThermometerWidth-1:0] s1_below_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_first_q <= 1'b0;
      s1_zero_q  <= 1'b0;
      s1_chip0_q <= 1'b0;
      s1_chip1_q <= 1'b0;
      s1_below_q <= '0;
    end else begin
      s1_valid_q <= streaming_q;
      s1_first_q <= streaming_q && (point_q == '0);
      s1_zero_q  <= segmented_q && (point_q >= AcqPointWidth'(SegmentPoints));
      s1_chip0_q <= chip_q;
      s1_chip1_q <= next_chip;
      for (int s = 1; s <= ThermometerWidth; s++) begin
        s1_below_q[s-1] <= (s < 32'(decimation_q)) &&
            ((MultipleWidth + 1)'(multiples_q[s]) + (MultipleWidth + 1)'(frac_q) <
             (MultipleWidth + 1)'(64'd1 << FracWidth));
      end
    end
  end

  // Stage 2: samples on the first chip
  logic s2_valid_q;
  logic s2_first_q;
  logic s2_zero_q;
  logic s2_chip0_q;
  logic s2_chip1_q;
  logic [DecimationWidth-1:0] s2_weight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q  <= 1'b0;
      s2_first_q  <= 1'b0;
      s2_zero_q   <= 1'b0;
      s2_chip0_q  <= 1'b0;
      s2_chip1_q  <= 1'b0;
      s2_weight_q <= '0;
    end else begin
      s2_valid_q  <= s1_valid_q;
      s2_first_q  <= s1_first_q;
      s2_zero_q   <= s1_zero_q;
      s2_chip0_q  <= s1_chip0_q;
      s2_chip1_q  <= s1_chip1_q;
      s2_weight_q <= DecimationWidth'($countones(s1_below_q)) + 1'b1;
    end
  end

  // Stage 3: weighted sum of the two chips, scaled into the FFT point
  point_value_t first_part;
  point_value_t second_part;
  point_value_t point_value;
  fft_data_t scaled_point;

  assign first_part = s2_chip0_q ? -point_value_t'(s2_weight_q) : point_value_t'(s2_weight_q);
  logic [DecimationWidth-1:0] second_weight;

  assign second_weight = decimation_q - s2_weight_q;
  assign second_part = s2_chip1_q ? -point_value_t'(second_weight) : point_value_t'(second_weight);
  assign point_value = first_part + second_part;

  always_comb begin
    unique case (gain_q)
      GainWidth'(1): scaled_point = fft_data_t'(point_value) <<< (ReplicaShift + 1);
      GainWidth'(2): scaled_point = fft_data_t'(point_value) <<< (ReplicaShift + 2);
      GainWidth'(3): scaled_point = fft_data_t'(point_value) <<< (ReplicaShift + 3);
      GainWidth'(4): scaled_point = fft_data_t'(point_value) <<< (ReplicaShift + 4);
      default:       scaled_point = fft_data_t'(point_value) <<< ReplicaShift;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
      out_o       <= '0;
    end else begin
      out_valid_o   <= s2_valid_q;
      out_o.first   <= s2_first_q;
      out_o.shift   <= ReplicaMask;
      out_o.point.i <= s2_zero_q ? '0 : scaled_point;
      out_o.point.q <= '0;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{signal_i.boc_k, signal_i.boc_cos, code_i.signal};

  assign ready_o = ready_q;
  assign step_o = point_step_q;
  assign prepared_o = prepared_q;
  assign idle_o = !streaming_q && !prime_q && !s1_valid_q && !s2_valid_q && !out_valid_o &&
      !fetching_q && !setup_busy_q;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {setup_i, prepare_i, start_i, cm_req_valid_o, cm_rsp_valid_i, out_valid_o}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> prepared_q && ready_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !streaming_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cm_req_valid_o && !cm_req_ready_i |=> cm_req_valid_o && $stable(
      cm_req_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cm_rsp_valid_i |-> fetching_q || abort_i || $past(
      abort_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready_q |-> point_step_q != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prepare_i && segmented_i |-> (start_index_i < signal_i.code_length) && signal_i.mem_code);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      prepare_i && !segmented_i |-> (start_index_i == '0) && (start_frac_i == '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni) prepare_i |-> ready_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      streaming_q |-> frac_sum_q == {1'b0, frac_q} + {1'b0, point_step_q});
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ready_q |-> (32'(decimation_q) << gain_q) <= GainLimit || gain_q == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q && (decimation_q != '0) |-> (32'(decimation_q) << (gain_q + 1)) > GainLimit);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s2_valid_q |-> (scaled_point >>> (ReplicaShift + 32'(gain_q))) == fft_data_t'(point_value));
`endif

endmodule
