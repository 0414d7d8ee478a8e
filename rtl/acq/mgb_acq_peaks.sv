// Peak tracker and noise floor of the acquisition engine
//
// Keeps the four largest separated cells of a code in registers and takes
// one cell per cycle: the neighbour tests and value compares against all
// four entries run in parallel, and the new list is built from the one the
// cell before left. The cell values are also summed, and after the code's
// last cell a serial divider forms the noise floor in 32 cycles.
module mgb_acq_peaks
  import mgb_acq_pkg::*;
#(
    parameter type cell_t   = mgb_acq_pkg::mgb_acq_cell_t,
    parameter type peak_t   = mgb_acq_pkg::mgb_acq_peak_t,
    parameter type result_t = mgb_acq_pkg::mgb_acq_result_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic  cell_valid_i,
    input cell_t cell_i,

    input logic code_overflow_i,
    input logic inverse_overflow_i,
    input logic abort_i,

    output logic                          result_valid_o,
    output logic    [CodeNumberWidth-1:0] result_code_o,
    output result_t                       result_o,
    output logic                          idle_o
);

  localparam int unsigned HalfWidth = TotalWidth / 2;
  localparam logic [AcqPointWidth-1:0] LagNear = AcqPointWidth'(1);
  localparam logic [AcqPointWidth-1:0] LagNearBelow = '1;
  localparam logic [AcqPointWidth-1:0] LagFar = AcqPointWidth'(2);
  localparam logic [AcqPointWidth-1:0] LagFarBelow = AcqPointWidth'(AcqPoints - 2);

  // Neighbour test, two lags and one bin. At two points per chip the
  // correlation of one signal reaches two lags to either side. Lags wrap at
  // 2,048 in a standard search. In a segment
  // search the hypotheses stay below 64,575, so the 16-bit difference
  // never wraps.
  function automatic logic neighbour(input logic segmented, input logic [LagWidth-1:0] entry_lag,
                                     input logic [BinWidth-1:0] entry_bin,
                                     input logic [LagWidth-1:0] cell_lag,
                                     input logic [BinWidth-1:0] cell_bin);
    logic [AcqPointWidth-1:0] lag_step;
    logic [LagWidth-1:0] hypothesis_step;
    logic [BinWidth-1:0] bin_step;
    logic lag_near;
    logic hypothesis_near;
    logic bin_near;
    lag_step = entry_lag[AcqPointWidth-1:0] - cell_lag[AcqPointWidth-1:0];
    hypothesis_step = entry_lag - cell_lag;
    bin_step = entry_bin - cell_bin;
    lag_near = (lag_step == '0) || (lag_step == LagNear) || (lag_step == LagNearBelow) ||
        (lag_step == LagFar) || (lag_step == LagFarBelow);
    hypothesis_near = (hypothesis_step == '0) || (hypothesis_step == LagWidth'(1)) ||
        (hypothesis_step == '1) || (hypothesis_step == LagWidth'(2)) ||
        (hypothesis_step == LagWidth'(-2));
    lag_near = segmented ? hypothesis_near : lag_near;
    bin_near = (bin_step == '0) || (bin_step == BinWidth'(1)) || (bin_step == '1);
    neighbour = lag_near && bin_near;
  endfunction

  // List update
  peak_t entries_q[NumPeaks];
  logic [NumPeaks-1:0] used_q;
  peak_t base_entries[NumPeaks];
  logic [NumPeaks-1:0] base_used;
  peak_t next_entries[NumPeaks];
  logic [NumPeaks-1:0] next_used;
  logic [NumPeaks-1:0] near;
  logic [NumPeaks-1:0] at_least;

  always_comb begin
    for (int e = 0; e < NumPeaks; e++) begin
      base_entries[e] = entries_q[e];
      base_used[e] = used_q[e] && !cell_i.code_first;
      near[e] = base_used[e] &&
          neighbour(cell_i.segmented, entries_q[e].lag, entries_q[e].bin, cell_i.lag, cell_i.bin);
      at_least[e] = entries_q[e].value >= cell_i.value;
    end
  end

  peak_t kept[NumPeaks];
  logic [NumPeaks-1:0] kept_at_least;
  logic [PeakCountWidth-1:0] kept_count;
  logic [PeakCountWidth-1:0] place;
  logic drop;
  peak_t incoming;

  always_comb begin
    incoming.value = cell_i.value;
    incoming.lag = cell_i.lag;
    incoming.bin = cell_i.bin;

    // Remove the neighbours, keeping the order
    kept_count = '0;
    for (int e = 0; e < NumPeaks; e++) begin
      kept[e] = '0;
      kept_at_least[e] = 1'b0;
    end
    for (int e = 0; e < NumPeaks; e++) begin
      if (base_used[e] && !near[e]) begin
        kept[kept_count[1:0]] = base_entries[e];
        kept_at_least[kept_count[1:0]] = at_least[e];
        kept_count = kept_count + 1'b1;
      end
    end

    drop = |(near & at_least) ||
        ((kept_count == PeakCountWidth'(NumPeaks)) && kept_at_least[NumPeaks-1]);

    if (kept_count == PeakCountWidth'(NumPeaks)) begin
      kept_count = PeakCountWidth'(NumPeaks - 1);
    end
    place = '0;
    for (int e = 0; e < NumPeaks; e++) begin
      if ((PeakCountWidth'(e) < kept_count) && kept_at_least[e]) begin
        place = place + 1'b1;
      end
    end

    // Insert after every entry at least as large
    for (int e = 0; e < NumPeaks; e++) begin
      next_used[e] = 1'b0;
      next_entries[e] = '0;
      if (PeakCountWidth'(e) < place) begin
        next_entries[e] = kept[e];
        next_used[e] = 1'b1;
      end else if (PeakCountWidth'(e) == place) begin
        next_entries[e] = incoming;
        next_used[e] = 1'b1;
      end else if (PeakCountWidth'(e) <= kept_count) begin
        next_entries[e] = kept[(e+NumPeaks-1)%NumPeaks];
        next_used[e] = 1'b1;
      end
    end

    if (drop) begin
      for (int e = 0; e < NumPeaks; e++) begin
        next_entries[e] = base_entries[e];
        next_used[e] = base_used[e];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      used_q <= '0;
      for (int e = 0; e < NumPeaks; e++) begin
        entries_q[e] <= '0;
      end
    end else if (cell_valid_i) begin
      used_q <= next_used;
      for (int e = 0; e < NumPeaks; e++) begin
        entries_q[e] <= next_entries[e];
      end
    end
  end

  // Sum and count of the cells, the high half one cycle behind the low half
  logic [HalfWidth-1:0] total_low_q;
  logic [HalfWidth-1:0] total_high_q;
  logic carry_q;
  logic [CellCountWidth-1:0] count_q;
  logic [HalfWidth:0] low_sum;
  logic [HalfWidth-1:0] low_base;

  assign low_base = cell_i.code_first ? '0 : total_low_q;
  assign low_sum  = {1'b0, low_base} + {1'b0, cell_i.value};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      total_low_q  <= '0;
      total_high_q <= '0;
      carry_q      <= 1'b0;
      count_q      <= '0;
    end else begin
      if (cell_valid_i) begin
        total_low_q <= low_sum[HalfWidth-1:0];
        carry_q     <= low_sum[HalfWidth];
        count_q     <= cell_i.code_first ? CellCountWidth'(1) : count_q + 1'b1;
      end else begin
        carry_q <= 1'b0;
      end
      if (cell_valid_i && cell_i.code_first) begin
        total_high_q <= '0;
      end else begin
        total_high_q <= total_high_q + HalfWidth'(carry_q);
      end
    end
  end

  // Inverse overflow of the code in progress
  logic inverse_overflow_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inverse_overflow_q <= 1'b0;
    end else if (result_valid_o || abort_i) begin
      inverse_overflow_q <= inverse_overflow_i;
    end else if (inverse_overflow_i) begin
      inverse_overflow_q <= 1'b1;
    end
  end

  // Serial divider for the noise floor. The quotient fits 32 bits because no
  // cell exceeds 2^32, so the high half of the total is below the count.
  typedef enum logic [1:0] {
    DivideIdle   = 2'd0,
    DivideSettle = 2'd1,
    DivideRun    = 2'd2,
    DivideDone   = 2'd3
  } divide_state_e;

  divide_state_e divide_state_q;
  logic [DivideStepWidth-1:0] divide_step_q;
  logic [RemainderWidth-1:0] remainder_q;
  logic [HalfWidth-1:0] dividend_q;
  logic [QuotientWidth-1:0] quotient_q;
  logic [CodeNumberWidth-1:0] code_q;
  logic [RemainderWidth:0] shifted;
  logic [RemainderWidth:0] difference;

  assign shifted = {remainder_q, dividend_q[HalfWidth-1]};
  assign difference = shifted - (RemainderWidth + 1)'(count_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      divide_state_q <= DivideIdle;
      divide_step_q  <= '0;
      remainder_q    <= '0;
      dividend_q     <= '0;
      quotient_q     <= '0;
      code_q         <= '0;
    end else begin
      unique case (divide_state_q)
        DivideIdle: begin
          if (cell_valid_i && cell_i.code_last) begin
            divide_state_q <= DivideSettle;
            code_q         <= cell_i.code;
          end
        end
        DivideSettle: begin
          divide_state_q <= DivideRun;
          divide_step_q  <= '0;
          remainder_q    <= RemainderWidth'(total_high_q + HalfWidth'(carry_q));
          dividend_q     <= total_low_q;
        end
        DivideRun: begin
          if (difference[RemainderWidth]) begin
            remainder_q <= shifted[RemainderWidth-1:0];
          end else begin
            remainder_q <= difference[RemainderWidth-1:0];
          end
          quotient_q    <= {quotient_q[QuotientWidth-2:0], !difference[RemainderWidth]};
          dividend_q    <= {dividend_q[HalfWidth-2:0], 1'b0};
          divide_step_q <= divide_step_q + 1'b1;
          if (divide_step_q == DivideStepWidth'(QuotientWidth - 1)) begin
            divide_state_q <= DivideDone;
          end
        end
        default: begin
          divide_state_q <= DivideIdle;
        end
      endcase
      if (abort_i) begin
        divide_state_q <= DivideIdle;
      end
    end
  end

  // Result of the code
  always_comb begin
    result_o          = '0;
    result_o.overflow = code_overflow_i || inverse_overflow_q;
    result_o.noise    = quotient_q;
    result_o.count    = PeakCountWidth'($countones(used_q));
    for (int e = 0; e < NumPeaks; e++) begin
      if (used_q[e]) begin
        result_o.peaks[e] = entries_q[e];
      end
    end
  end

  assign result_valid_o = (divide_state_q == DivideDone);
  assign result_code_o = code_q;
  assign idle_o = (divide_state_q == DivideIdle) && !cell_valid_i;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(cell_valid_i));
  // The list stays packed and sorted, largest first.
  for (genvar e = 1; e < NumPeaks; e++) begin : gen_order
    assert property (@(posedge clk_i) disable iff (!rst_ni) used_q[e] |-> used_q[e-1]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        used_q[e] |-> entries_q[e-1].value >= entries_q[e].value);
  end
  // No cell of the next code arrives before the divider is done.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cell_valid_i |-> divide_state_q == DivideIdle);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      divide_state_q == DivideSettle |-> total_high_q + HalfWidth'(carry_q) <
      HalfWidth'(count_q));
`endif

endmodule
