// Doppler mixer of the acquisition engine
//
// Streams one block of the snapshot per frame, one point per cycle, and
// multiplies each point by exp(-j theta) with theta = n F for point n of the
// block. A new frame can follow the last point of the one before with no
// gap. The snapshot RAM is read once every four points.
module mgb_acq_mixer
  import mgb_acq_pkg::*;
  import mgb_acq_fft_pkg::*;
#(
    parameter type req_t = mgb_acq_fft_pkg::mgb_fft_req_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic                       cmd_valid_i,
    output logic                       cmd_ready_o,
    input  logic [MixerPhaseWidth-1:0] cmd_frequency_i,
    input  logic [  AcqBlockWidth-1:0] cmd_block_i,
    input  logic                       abort_i,

    output logic                         ram_req_o,
    output logic [SnapshotAddrWidth-1:0] ram_addr_o,
    input  logic [SnapshotWordWidth-1:0] ram_rdata_i,

    output logic out_valid_o,
    output req_t out_o,
    output logic idle_o
);

  localparam int unsigned QuarterEntries = 16;
  localparam int unsigned ProductWidth = LevelWidth + MixerValueWidth;

  typedef logic signed [MixerValueWidth-1:0] table_t;
  typedef logic signed [LevelWidth-1:0] level_t;
  typedef logic signed [ProductWidth-1:0] product_t;
  typedef logic signed [MixedWidth-1:0] mixed_t;

  // Sine quarter, round(127 sin(2 pi (t + 1/2) / 64)) for t = 0 to 15
  localparam table_t [QuarterEntries-1:0] Quarter = {
    8'sd127,
    8'sd126,
    8'sd123,
    8'sd120,
    8'sd115,
    8'sd109,
    8'sd102,
    8'sd94,
    8'sd85,
    8'sd76,
    8'sd65,
    8'sd54,
    8'sd43,
    8'sd31,
    8'sd19,
    8'sd6
  };

  function automatic table_t sine(input logic [MixerTableWidth-1:0] step);
    logic [3:0] index;
    index = step[4] ? ~step[3:0] : step[3:0];
    sine  = step[5] ? -Quarter[index] : Quarter[index];
  endfunction

  // Point counter and phase
  logic active_q;
  logic [AcqPointWidth-1:0] point_q;
  logic [AcqBlockWidth-1:0] block_q;
  logic [MixerPhaseWidth-1:0] frequency_q;
  logic [MixerPhaseWidth-1:0] phase_q;
  logic last_point;
  logic take;

  assign last_point = active_q && (point_q == AcqPointWidth'(AcqPoints - 1));
  assign cmd_ready_o = !active_q || last_point;
  assign take = cmd_valid_i && cmd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q    <= 1'b0;
      point_q     <= '0;
      block_q     <= '0;
      frequency_q <= '0;
      phase_q     <= '0;
    end else begin
      if (take) begin
        active_q    <= 1'b1;
        point_q     <= '0;
        block_q     <= cmd_block_i;
        frequency_q <= cmd_frequency_i;
        phase_q     <= '0;
      end else if (last_point) begin
        active_q <= 1'b0;
      end else if (active_q) begin
        point_q <= point_q + 1'b1;
        phase_q <= phase_q + frequency_q;
      end
    end
  end

  assign ram_req_o  = active_q && (point_q[1:0] == 2'd0);
  assign ram_addr_o = {block_q, point_q[AcqPointWidth-1:2]};

  // Stage 1: snapshot word and phase step
  logic s1_valid_q;
  logic s1_first_q;
  logic [1:0] s1_lane_q;
  logic [MixerTableWidth-1:0] s1_step_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_first_q <= 1'b0;
      s1_lane_q  <= '0;
      s1_step_q  <= '0;
    end else begin
      s1_valid_q <= active_q;
      s1_first_q <= active_q && (point_q == '0);
      s1_lane_q  <= point_q[1:0];
      s1_step_q  <= phase_q[MixerPhaseWidth-1-:MixerTableWidth];
    end
  end

  logic [7:0] s1_code;
  assign s1_code = ram_rdata_i[8*s1_lane_q+:8];

  // Stage 2: levels, sine and cosine
  logic   s2_valid_q;
  logic   s2_first_q;
  level_t s2_level_i_q;
  level_t s2_level_q_q;
  table_t s2_sin_q;
  table_t s2_cos_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q   <= 1'b0;
      s2_first_q   <= 1'b0;
      s2_level_i_q <= '0;
      s2_level_q_q <= '0;
      s2_sin_q     <= '0;
      s2_cos_q     <= '0;
    end else begin
      s2_valid_q   <= s1_valid_q;
      s2_first_q   <= s1_first_q;
      s2_level_i_q <= level_t'({s1_code[7:4], 1'b1});
      s2_level_q_q <= level_t'({s1_code[3:0], 1'b1});
      s2_sin_q     <= sine(s1_step_q);
      s2_cos_q     <= sine(s1_step_q + 6'd16);
    end
  end

  // Stage 3: products
  logic s3_valid_q;
  logic s3_first_q;
  product_t s3_ic_q;
  product_t s3_qs_q;
  product_t s3_qc_q;
  product_t s3_is_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
      s3_first_q <= 1'b0;
      s3_ic_q    <= '0;
      s3_qs_q    <= '0;
      s3_qc_q    <= '0;
      s3_is_q    <= '0;
    end else begin
      s3_valid_q <= s2_valid_q;
      s3_first_q <= s2_first_q;
      s3_ic_q    <= s2_level_i_q * s2_cos_q;
      s3_qs_q    <= s2_level_q_q * s2_sin_q;
      s3_qc_q    <= s2_level_q_q * s2_cos_q;
      s3_is_q    <= s2_level_i_q * s2_sin_q;
    end
  end

  // Stage 4: sums into the FFT point
  mixed_t mixed_i;
  mixed_t mixed_q;

  assign mixed_i = mixed_t'(s3_ic_q) + mixed_t'(s3_qs_q);
  assign mixed_q = mixed_t'(s3_qc_q) - mixed_t'(s3_is_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_o <= 1'b0;
      out_o       <= '0;
    end else begin
      out_valid_o   <= s3_valid_q;
      out_o.first   <= s3_first_q;
      out_o.shift   <= SignalMask;
      out_o.point.i <= fft_data_t'(mixed_i);
      out_o.point.q <= fft_data_t'(mixed_q);
    end
  end

  assign idle_o = !active_q && !s1_valid_q && !s2_valid_q && !s3_valid_q && !out_valid_o;

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({cmd_valid_i, out_valid_o}));
  // A command waits until it is taken, and only a search abort withdraws it.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cmd_valid_i && !cmd_ready_o && !abort_i |=> cmd_valid_i && $stable(
      cmd_frequency_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      out_valid_o |-> (out_o.point.i <= 16'sd2685) && (out_o.point.i >= -16'sd2685));
`endif

endmodule
