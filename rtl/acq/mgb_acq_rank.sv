// Ranking values of the acquisition engine
//
// Turns each line of cells (one bin of the last block) into ranking values
// for the peak tracker. A cell first gets half of its larger lag neighbour,
// w = v + max(left, right) / 2, which waits for the right neighbour, and the
// value at position 0 is sent last because its left neighbour in a standard
// search is the line's last cell. Then w is added to the w of the same
// position in the bin before, kept in one of two line banks that swap from
// bin to bin, and the pair is reported at the bin with the larger w.
module mgb_acq_rank
  import mgb_acq_pkg::*;
#(
    parameter type cell_t = mgb_acq_pkg::mgb_acq_cell_t
) (
    input logic clk_i,
    input logic rst_ni,

    input logic  cell_valid_i,
    input cell_t cell_i,

    output logic  cell_valid_o,
    output cell_t cell_o,

    output logic idle_o
);

  localparam int unsigned Banks = 2;
  localparam int unsigned SumWidth = CellWidth + 2;

  typedef logic [CellWidth-1:0] value_t;
  typedef logic [AcqPointWidth-1:0] position_t;

  // Line window: the held cell waits for its right neighbour
  typedef enum logic [1:0] {
    TailNone  = 2'd0,
    TailLast  = 2'd1,
    TailFirst = 2'd2
  } tail_e;

  cell_t hold_q;
  position_t hold_position_q;
  value_t left_q;
  cell_t first_q;
  value_t second_q;
  logic code_first_pending_q;
  tail_e tail_q;

  logic emit_valid;
  cell_t emit_cell;
  position_t emit_position;
  value_t emit_center;
  value_t emit_left;
  value_t emit_right;
  value_t emit_larger;
  value_t emit_half;
  logic emit_code_last;
  position_t position;
  logic arrive_first;
  logic arrive_second;
  logic arrive_later;

  assign position = cell_i.line_first ? '0 : hold_position_q + 1'b1;
  assign arrive_first = cell_valid_i && cell_i.line_first;
  assign arrive_second = cell_valid_i && !cell_i.line_first && (position == position_t'(1));
  assign arrive_later = cell_valid_i && !cell_i.line_first && (position > position_t'(1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q               <= '0;
      hold_position_q      <= '0;
      left_q               <= '0;
      first_q              <= '0;
      second_q             <= '0;
      code_first_pending_q <= 1'b0;
      tail_q               <= TailNone;
    end else begin
      if (cell_valid_i) begin
        hold_q          <= cell_i;
        hold_position_q <= position;
        left_q          <= hold_q.value;
      end
      if (arrive_first) begin
        first_q <= cell_i;
        if (cell_i.code_first) begin
          code_first_pending_q <= 1'b1;
        end
      end
      if (arrive_second) begin
        second_q <= cell_i.value;
      end
      if (emit_valid) begin
        code_first_pending_q <= 1'b0;
      end

      unique case (tail_q)
        TailNone: begin
          if (cell_valid_i && cell_i.line_last) begin
            tail_q <= TailLast;
          end
        end
        TailLast: tail_q <= TailFirst;
        default:  tail_q <= TailNone;
      endcase
    end
  end

  // Lag step: w = v + max(left, right) / 2. Inside a line the right
  // neighbour is the arriving cell. The line's last cell and position 0 follow
  // in the two cycles after the line, with the other end of the line as
  // their outer neighbour in a standard search and none in a segment search.

  always_comb begin
    emit_valid     = 1'b0;
    emit_cell      = hold_q;
    emit_position  = hold_position_q;
    emit_center    = hold_q.value;
    emit_left      = left_q;
    emit_right     = cell_i.value;
    emit_code_last = 1'b0;
    unique case (tail_q)
      TailLast: begin
        emit_valid = 1'b1;
        emit_right = hold_q.segmented ? '0 : first_q.value;
      end
      TailFirst: begin
        emit_valid     = 1'b1;
        emit_cell      = first_q;
        emit_position  = '0;
        emit_center    = first_q.value;
        emit_left      = hold_q.segmented ? '0 : hold_q.value;
        emit_right     = second_q;
        emit_code_last = hold_q.code_last;
      end
      default: begin
        emit_valid = arrive_later;
      end
    endcase
    emit_larger = (emit_left > emit_right) ? emit_left : emit_right;
    emit_half   = emit_larger >> 1;
  end

  // Stage 1: the larger neighbour
  logic s1_valid_q;
  cell_t s1_cell_q;
  position_t s1_position_q;
  value_t s1_center_q;
  value_t s1_half_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q    <= 1'b0;
      s1_cell_q     <= '0;
      s1_position_q <= '0;
      s1_center_q   <= '0;
      s1_half_q     <= '0;
    end else begin
      s1_valid_q <= emit_valid;
      if (emit_valid) begin
        s1_cell_q            <= emit_cell;
        s1_cell_q.code_first <= code_first_pending_q;
        s1_cell_q.code_last  <= emit_code_last;
        s1_position_q        <= emit_position;
        s1_center_q          <= emit_center;
        s1_half_q            <= emit_half;
      end
    end
  end

  // Stage 2: w, and the line banks. No cell exceeds 2^31, so w stays below
  // 2^32.
  logic s2_valid_q;
  cell_t s2_cell_q;
  position_t s2_position_q;
  value_t s2_weight_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q    <= 1'b0;
      s2_cell_q     <= '0;
      s2_position_q <= '0;
      s2_weight_q   <= '0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        s2_cell_q     <= s1_cell_q;
        s2_position_q <= s1_position_q;
        s2_weight_q   <= s1_center_q + s1_half_q;
      end
    end
  end

  // Bin b writes bank b mod 2 and reads the w of bin b - 1 from the other
  value_t bank_rdata[Banks];

  for (genvar b = 0; b < Banks; b++) begin : gen_bank
    logic bank_read;
    logic bank_write;

    assign bank_write = s2_valid_q && (s2_cell_q.bin[0] == 1'(b));
    assign bank_read  = s2_valid_q && (s2_cell_q.bin[0] != 1'(b));

    mgb_ram_sp #(
        .Words(AcqPoints),
        .Width(CellWidth)
    ) u_line (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (bank_read || bank_write),
        .we_i   (bank_write),
        .addr_i (s2_position_q),
        .wdata_i(s2_weight_q),
        .rdata_o(bank_rdata[b])
    );
  end

  // Stage 3: the pair of bins
  logic s3_valid_q;
  cell_t s3_cell_q;
  value_t s3_weight_q;
  logic s3_first_bin_q;
  value_t previous;
  logic [SumWidth-1:0] pair_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q     <= 1'b0;
      s3_cell_q      <= '0;
      s3_weight_q    <= '0;
      s3_first_bin_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
      if (s2_valid_q) begin
        s3_cell_q      <= s2_cell_q;
        s3_weight_q    <= s2_weight_q;
        s3_first_bin_q <= (s2_cell_q.bin == '0);
      end
    end
  end

  assign previous = s3_first_bin_q ? '0 : bank_rdata[~s3_cell_q.bin[0]];
  assign pair_sum = {2'b0, s3_weight_q} + {2'b0, previous};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_valid_o <= 1'b0;
      cell_o       <= '0;
    end else begin
      cell_valid_o <= s3_valid_q;
      if (s3_valid_q) begin
        cell_o       <= s3_cell_q;
        cell_o.value <= CellWidth'(pair_sum >> RankShift);
        if (previous > s3_weight_q) begin
          cell_o.bin <= s3_cell_q.bin - 1'b1;
        end
      end
    end
  end

  assign idle_o = !cell_valid_i && (tail_q == TailNone) && !s1_valid_q && !s2_valid_q &&
      !s3_valid_q && !cell_valid_o;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {cell_valid_i, cell_valid_o}
  ));
  // Lines are whole frames of the last block, so the next line starts
  // thousands of cycles after the two tail cycles.
  assert property (@(posedge clk_i) disable iff (!rst_ni) tail_q != TailNone |-> !cell_valid_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cell_valid_i && !cell_i.line_first |-> hold_q.bin == cell_i.bin);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cell_valid_i && cell_i.line_last |-> position > position_t'(1));
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_valid_q |-> !$isunknown(previous));
`endif

endmodule
