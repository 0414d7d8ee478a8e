// Stimulus and checks of one mgb_tag_pipe configuration

module tb_prim_tag_pipe #(
    parameter int unsigned Latency = 2,
    parameter int unsigned Cycles = 1000
) (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        stop,
    output logic        done,
    output int unsigned checks,
    output int unsigned errors
);

  typedef struct packed {
    logic [3:0]  kind;
    logic [10:0] channel;
  } tag_t;

  logic in_valid;
  tag_t tag;
  logic [Latency-1:0] valid;
  tag_t tag_out;

  mgb_tag_pipe #(
      .tag_t  (tag_t),
      .Latency(Latency)
  ) u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .in_valid_i(in_valid),
      .tag_i     (tag),
      .valid_o   (valid),
      .tag_o     (tag_out)
  );

  // Stimulus
  // Inputs change on the falling edge, and the tag is random in every cycle.
  initial begin
    in_valid = 1'b0;
    tag = '0;
    done = 1'b0;
    @(posedge rst_n);
    for (int unsigned cycle = 0; cycle < Cycles && !stop; cycle++) begin
      @(negedge clk);
      in_valid = ($urandom_range(2) != 0);
      tag = tag_t'($urandom);
    end
    @(negedge clk);
    in_valid = 1'b0;
    repeat (Latency + 2) @(negedge clk);
    done = 1'b1;
  end

  // Checks
  // The inputs of the last Latency edges since reset, newest first. A reset
  // empties the history, so an entry before it counts as no valid input.
  logic history_valid[Latency];
  tag_t history_tag[Latency];

  initial begin
    checks = 0;
    errors = 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int k = 0; k < int'(Latency); k++) begin
        history_valid[k] = 1'b0;
        history_tag[k] = '0;
      end
    end else begin
      checks++;
      for (int k = 0; k < int'(Latency); k++) begin
        if (valid[k] !== history_valid[k]) begin
          errors++;
          if (errors <= 10) begin
            $display("ERROR latency %0d: stage %0d valid %b, expected %b", Latency, k, valid[k],
                     history_valid[k]);
          end
        end
      end
      if (history_valid[Latency-1] && tag_out !== history_tag[Latency-1]) begin
        errors++;
        if (errors <= 10) begin
          $display("ERROR latency %0d: tag %h, expected %h", Latency, tag_out,
                   history_tag[Latency-1]);
        end
      end
      for (int k = int'(Latency) - 1; k > 0; k--) begin
        history_valid[k] = history_valid[k-1];
        history_tag[k] = history_tag[k-1];
      end
      history_valid[0] = in_valid;
      history_tag[0] = tag;
    end
  end

endmodule
