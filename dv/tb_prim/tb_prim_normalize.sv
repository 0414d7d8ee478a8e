// Stimulus and checks of one mgb_normalize configuration

module tb_prim_normalize #(
    parameter int unsigned ValueWidth = 48,
    parameter int unsigned PositionWidth = 6,
    parameter int unsigned FractionWidth = 16,
    parameter int unsigned RandomValues = 1000
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        stop,
    output logic        done,
    output int unsigned checks,
    output int unsigned errors
);

  localparam int unsigned Latency = 2;
  // Every value is sent when there are at most this many
  localparam int unsigned ExhaustiveWidth = 12;

  typedef logic [ValueWidth-1:0] value_t;
  typedef logic [PositionWidth-1:0] position_t;
  typedef logic [FractionWidth-1:0] fraction_t;

  typedef struct {
    value_t value;
    logic zero;
    position_t position;
    fraction_t fraction;
    longint unsigned cycle;
  } expected_t;

  logic in_valid;
  value_t value;
  logic out_valid;
  logic zero;
  position_t position;
  fraction_t fraction;

  mgb_normalize #(
      .ValueWidth   (ValueWidth),
      .PositionWidth(PositionWidth),
      .FractionWidth(FractionWidth)
  ) u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .value_i    (value),
      .out_valid_o(out_valid),
      .zero_o     (zero),
      .position_o (position),
      .fraction_o (fraction)
  );

  // Reference
  // The position is the largest power of two that does not exceed the value,
  // found by comparing magnitudes, and the fraction takes the bits below it
  // one at a time, padded with zeros past the end of the value.
  function automatic expected_t reference(input value_t v);
    expected_t result;
    logic [ValueWidth:0] power;
    int unsigned top;
    result.value = v;
    result.zero = (v == '0);
    top = 0;
    for (int unsigned i = 0; i < ValueWidth; i++) begin
      power = (ValueWidth + 1)'(1) << i;
      if ({1'b0, v} >= power) begin
        top = i;
      end
    end
    result.position = PositionWidth'(top);
    result.fraction = '0;
    for (int j = 0; j < int'(FractionWidth); j++) begin
      if (int'(top) - 1 - j >= 0) begin
        result.fraction[FractionWidth-1-j] = v[int'(top)-1-j];
      end
    end
    result.cycle = 0;
    return result;
  endfunction

  // Values with a uniformly drawn leading one, and now and then zero
  function automatic value_t random_value();
    value_t v;
    int unsigned top;
    v = '0;
    for (int unsigned chunk = 0; chunk < ValueWidth; chunk += 32) begin
      v = (v << 32) | value_t'($urandom);
    end
    if ($urandom_range(31) == 0) begin
      return '0;
    end
    top = $urandom_range(ValueWidth - 1);
    v = v & ((value_t'(1) << top) - value_t'(1));
    return v | (value_t'(1) << top);
  endfunction

  // Directed values: every value of a narrow unit, else the edges of each power of two
  value_t directed[$];

  initial begin
    if (ValueWidth <= ExhaustiveWidth) begin
      for (longint unsigned v = 0; v < (longint'(1) << ValueWidth); v++) begin
        directed.push_back(value_t'(v));
      end
    end else begin
      directed.push_back('0);
      directed.push_back('1);
      for (int unsigned i = 0; i < ValueWidth; i++) begin
        directed.push_back(value_t'(1) << i);
        directed.push_back((value_t'(1) << i) - value_t'(1));
        directed.push_back((value_t'(1) << i) + value_t'(1));
        directed.push_back(~value_t'(0) >> i);
      end
    end
  end

  // Stimulus
  // Inputs change on the falling edge, with random gaps, and the value is
  // random while in_valid is low so that a stage that takes it would show.
  int unsigned sent;

  initial begin
    in_valid = 1'b0;
    value = '0;
    done = 1'b0;
    sent = 0;
    @(posedge rst_n);
    while (!stop && sent < directed.size() + RandomValues) begin
      @(negedge clk);
      if (!rst_n) begin
        in_valid = 1'b0;
      end else if ($urandom_range(3) != 0) begin
        in_valid = 1'b1;
        value = (sent < directed.size()) ? directed[sent] : random_value();
        sent++;
      end else begin
        in_valid = 1'b0;
        value = random_value();
      end
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (Latency + 2) @(negedge clk);
    done = 1'b1;
  end

  // Checks
  expected_t pending[$];
  longint unsigned cycle;

  initial begin
    checks = 0;
    errors = 0;
    cycle = 0;
  end

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      pending.delete();
    end else begin
      if (in_valid) begin
        expected_t entry;
        entry = reference(value);
        entry.cycle = cycle;
        pending.push_back(entry);
      end
      if (out_valid) begin
        expected_t want;
        if (pending.size() == 0) begin
          $display("ERROR %0d/%0d/%0d: output with no value sent", ValueWidth, PositionWidth,
                   FractionWidth);
          errors++;
        end else begin
          want = pending.pop_front();
          checks++;
          if (cycle != want.cycle + Latency || zero !== want.zero ||
              position !== want.position || fraction !== want.fraction) begin
            errors++;
            if (errors <= 10) begin
              $display("ERROR %0d/%0d/%0d: value %h after %0d cycles gave zero %b position %0d",
                       ValueWidth, PositionWidth, FractionWidth, want.value, cycle - want.cycle,
                       zero, position, " fraction %h, expected zero %b position %0d fraction %h",
                       fraction, want.zero, want.position, want.fraction);
            end
          end
        end
      end
      if (pending.size() > 0 && cycle > pending[0].cycle + Latency) begin
        $display("ERROR %0d/%0d/%0d: value %h sent at cycle %0d has no output", ValueWidth,
                 PositionWidth, FractionWidth, pending[0].value, pending[0].cycle);
        errors++;
        void'(pending.pop_front());
      end
    end
  end

endmodule
