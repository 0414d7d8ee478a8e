// Testbench for the arithmetic primitives

module tb_prim;

  localparam int unsigned Units = 7;
  localparam longint unsigned WatchdogCycles = 64'd2_000_000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic stop = 1'b0;
  logic [Units-1:0] done;
  int unsigned checks[Units];
  int unsigned errors[Units];
  string names[Units] = '{
      "normalize 48/6/16",
      "normalize 64/6/20",
      "normalize 8/3/4",
      "normalize 6/3/8",
      "normalize 2/1/3",
      "tag pipe 2",
      "tag pipe 6"
  };

  always #5 clk = ~clk;

  // Configurations: the loop engine's, the widest value, and narrow ones
  // sent exhaustively, with fractions shorter and longer than the value
  tb_prim_normalize #(
      .ValueWidth   (48),
      .PositionWidth(6),
      .FractionWidth(16),
      .RandomValues (200_000)
  ) u_loop (
      .clk   (clk),
      .rst_n (rst_n),
      .stop  (stop),
      .done  (done[0]),
      .checks(checks[0]),
      .errors(errors[0])
  );

  tb_prim_normalize #(
      .ValueWidth   (64),
      .PositionWidth(6),
      .FractionWidth(20),
      .RandomValues (50_000)
  ) u_wide (
      .clk   (clk),
      .rst_n (rst_n),
      .stop  (stop),
      .done  (done[1]),
      .checks(checks[1]),
      .errors(errors[1])
  );

  tb_prim_normalize #(
      .ValueWidth   (8),
      .PositionWidth(3),
      .FractionWidth(4),
      .RandomValues (1000)
  ) u_short (
      .clk   (clk),
      .rst_n (rst_n),
      .stop  (stop),
      .done  (done[2]),
      .checks(checks[2]),
      .errors(errors[2])
  );

  tb_prim_normalize #(
      .ValueWidth   (6),
      .PositionWidth(3),
      .FractionWidth(8),
      .RandomValues (1000)
  ) u_long (
      .clk   (clk),
      .rst_n (rst_n),
      .stop  (stop),
      .done  (done[3]),
      .checks(checks[3]),
      .errors(errors[3])
  );

  tb_prim_normalize #(
      .ValueWidth   (2),
      .PositionWidth(1),
      .FractionWidth(3),
      .RandomValues (100)
  ) u_tiny (
      .clk   (clk),
      .rst_n (rst_n),
      .stop  (stop),
      .done  (done[4]),
      .checks(checks[4]),
      .errors(errors[4])
  );

  // Tag pipes of the shortest latency and of the logarithm's
  tb_prim_tag_pipe #(
      .Latency(2),
      .Cycles (20_000)
  ) u_pipe_short (
      .clk   (clk),
      .rst_n (rst_n),
      .stop  (stop),
      .done  (done[5]),
      .checks(checks[5]),
      .errors(errors[5])
  );

  tb_prim_tag_pipe #(
      .Latency(6),
      .Cycles (20_000)
  ) u_pipe_long (
      .clk   (clk),
      .rst_n (rst_n),
      .stop  (stop),
      .done  (done[6]),
      .checks(checks[6]),
      .errors(errors[6])
  );

  // Reset, once more in mid-traffic, then wait for every unit
  initial begin
    int unsigned passed;
    int unsigned failed;
    longint unsigned cycles;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (3000) @(negedge clk);
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    cycles = 0;
    while (done != '1 && cycles < WatchdogCycles) begin
      @(negedge clk);
      cycles++;
    end
    stop = 1'b1;
    passed = 0;
    failed = 0;
    for (int unsigned unit = 0; unit < Units; unit++) begin
      if (!done[unit]) begin
        $display("FAIL %s: watchdog expired after %0d cycles", names[unit], cycles);
        failed++;
      end else if (errors[unit] != 0 || checks[unit] == 0) begin
        $display("FAIL %s: %0d errors in %0d checks", names[unit], errors[unit],
                 checks[unit]);
        failed++;
      end else begin
        $display("PASS %s: %0d checks", names[unit], checks[unit]);
        passed++;
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_prim failed");
    end
    $finish;
  end

endmodule
