// FFT feedback delay line
//
// The line gives data_i back Delay cycles later. Short lines are a shift
// register of flops. Long lines pack PointsPerWord points into each word of a
// one-port RAM, which then sees one write and one read per word period, on
// different cycles. A RAM line whose input has carried no valid point for
// longer than its delay holds only bubbles, so it stops its RAM accesses
// until the next valid point.
module mgb_acq_fft_delay #(
    parameter int unsigned Delay = 1023,
    parameter int unsigned Width = 32,
    parameter int unsigned PointsPerWord = 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             valid_i,
    input  logic [Width-1:0] data_i,
    output logic [Width-1:0] data_o
);

  if (PointsPerWord == 1 && Delay == 0) begin : gen_wire
    logic unused_inputs;
    assign unused_inputs = ^{clk_i, rst_ni, valid_i};
    assign data_o = data_i;

  end else if (PointsPerWord == 1) begin : gen_flops
    logic [Width-1:0] line_q[Delay];
    logic unused_inputs;
    assign unused_inputs = ^{rst_ni, valid_i};

    // The shift register keeps shifting when idle. Bubbles come in as
    // zero, so it stops toggling by itself, and an enable would only cost a
    // multiplexer per flop.
    always_ff @(posedge clk_i) begin
      line_q[0] <= data_i;
      for (int unsigned k = 1; k < Delay; k++) begin
        line_q[k] <= line_q[k-1];
      end
    end

    assign data_o = line_q[Delay-1];

  end else begin : gen_ram
    localparam int unsigned Length = Delay + 1;
    localparam int unsigned Words = Length / PointsPerWord;
    localparam int unsigned TickWidth = $clog2(Length);
    localparam int unsigned PhaseWidth = $clog2(PointsPerWord);
    localparam int unsigned AddressWidth = TickWidth - PhaseWidth;
    localparam int unsigned WordWidth = PointsPerWord * Width;

    // Idle detection
    // The line keeps running for its delay plus a few cycles after the last
    // valid point, which covers the packing and unpacking of RAM words.
    localparam int unsigned Settle = Delay + 4;
    localparam int unsigned QuietWidth = $clog2(Settle + 1);
    localparam logic [QuietWidth-1:0] Quiet = QuietWidth'(Settle);

    logic [QuietWidth-1:0] quiet_q;
    logic running;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        quiet_q <= Quiet;
      end else if (valid_i) begin
        quiet_q <= '0;
      end else if (quiet_q != Quiet) begin
        quiet_q <= quiet_q + 1'b1;
      end
    end

    assign running = valid_i || (quiet_q != Quiet);

    // Word slots
    // Points enter at tick phases 0 to PointsPerWord-1 and their word is
    // written at the next phase 0. The word leaving at tick t was read at
    // phase PointsPerWord-3 and registered one cycle later, so the read
    // address is that of tick t+3 (modulo the line length).
    localparam logic [PhaseWidth-1:0] WritePhase = '0;
    localparam logic [PhaseWidth-1:0] ReadPhase = PhaseWidth'(PointsPerWord - 3);
    localparam logic [PhaseWidth-1:0] LoadPhase = PhaseWidth'(PointsPerWord - 2);
    localparam logic [TickWidth-1:0] ReadAhead = TickWidth'(3);
    localparam logic [PhaseWidth-1:0] SelectAhead = PhaseWidth'(1);

    logic [TickWidth-1:0] tick_q;
    logic [PhaseWidth-1:0] phase;
    logic [PointsPerWord-1:0][Width-1:0] capture_q;
    logic [PointsPerWord-1:0][Width-1:0] word_q;
    logic [TickWidth-1:0] read_tick;
    logic [AddressWidth-1:0] write_address;
    logic [AddressWidth-1:0] read_address;
    logic write;
    logic read;
    logic [AddressWidth-1:0] ram_address;
    logic [WordWidth-1:0] ram_rdata;
    logic [PhaseWidth-1:0] select;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tick_q <= '0;
      end else begin
        tick_q <= tick_q + 1'b1;
      end
    end

    assign phase = tick_q[PhaseWidth-1:0];

    // Packing
    always_ff @(posedge clk_i) begin
      if (running) begin
        capture_q[phase] <= data_i;
      end
    end

    // RAM port
    assign write = running && (phase == WritePhase);
    assign read = running && (phase == ReadPhase);
    assign write_address = tick_q[TickWidth-1:PhaseWidth] - 1'b1;
    assign read_tick = tick_q + ReadAhead;
    assign read_address = read_tick[TickWidth-1:PhaseWidth];

    // The read slot always falls on a word boundary of read_tick.
    logic unused_read_phase;
    assign unused_read_phase = ^read_tick[PhaseWidth-1:0];
    assign ram_address = write ? write_address : read_address;

    mgb_ram_sp #(
        .Words(Words),
        .Width(WordWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (write || read),
        .we_i   (write),
        .addr_i (ram_address),
        .wdata_i(capture_q),
        .rdata_o(ram_rdata)
    );

    // Unpacking
    always_ff @(posedge clk_i) begin
      if (running && phase == LoadPhase) begin
        word_q <= ram_rdata;
      end
    end

    assign select = phase + SelectAhead;
    assign data_o = word_q[select];

    if (PointsPerWord != 2 ** PhaseWidth || Length != 2 ** TickWidth || Words < 4)
    begin : gen_shape_error
      $error(
          "mgb_acq_fft_delay cannot build a line of %0d cycles from words of %0d points",
          Delay,
          PointsPerWord
      );
    end

`ifndef SYNTHESIS
    // Assertions
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(write && read));
    assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(tick_q));
`endif
  end

endmodule
