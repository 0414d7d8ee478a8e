// FFT unit testbench
//
// We stream the frames of a vector folder through one forward and one inverse
// FFT, with the gaps the listing gives, and compare every output point, the
// frame markers, the overflow flag and the latency. A chained forward and inverse pair checks the
// round trip against its input, and a reset in mid-frame is followed by a
// frame in the first cycle after the reset.
module tb_fft;
  import mgb_acq_fft_pkg::*;

  import "DPI-C" function int tb_error_count();

  localparam int Points = FftPoints;
  localparam int Latency = 2088;
  localparam int Sides = 2;
  localparam logic [FftStages-1:0] TripForwardShift = 11'h555;
  localparam logic [FftStages-1:0] TripInverseShift = 11'h2AA;
  localparam int TripFrames = 4;
  localparam int TripSigma = 2000;
  // The round trip adds rounding noise only. The written rules give about
  // 2.7 LSB rms and about 50 LSB at most on such frames, so we allow 4 and
  // 96.
  localparam real TripRmsLimit = 4.0;
  localparam int TripMaxLimit = 96;
  localparam int Watchdog = 400000;

  typedef struct {
    string name;
    int side;
    logic [FftStages-1:0] shift;
    int idle;
    int overflow;
    int base;
  } frame_t;

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Devices under test: 0 forward, 1 inverse, then the round-trip pair
  logic in_valid[Sides];
  mgb_fft_req_t in_req[Sides];
  logic out_valid[Sides];
  mgb_fft_rsp_t out_rsp[Sides];

  logic trip_in_valid;
  mgb_fft_req_t trip_in;
  logic trip_mid_valid;
  mgb_fft_rsp_t trip_mid;
  mgb_fft_req_t trip_mid_req;
  logic trip_out_valid;
  mgb_fft_rsp_t trip_out;

  mgb_acq_fft #(
      .Inverse(1'b0)
  ) u_forward (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid[0]),
      .in_i       (in_req[0]),
      .out_valid_o(out_valid[0]),
      .out_o      (out_rsp[0])
  );

  mgb_acq_fft #(
      .Inverse(1'b1)
  ) u_inverse (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid[1]),
      .in_i       (in_req[1]),
      .out_valid_o(out_valid[1]),
      .out_o      (out_rsp[1])
  );

  mgb_acq_fft #(
      .Inverse(1'b0)
  ) u_trip_forward (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (trip_in_valid),
      .in_i       (trip_in),
      .out_valid_o(trip_mid_valid),
      .out_o      (trip_mid)
  );

  always_comb begin
    trip_mid_req = '0;
    trip_mid_req.first = trip_mid.first;
    trip_mid_req.shift = TripInverseShift;
    trip_mid_req.point = trip_mid.point;
  end

  mgb_acq_fft #(
      .Inverse(1'b1)
  ) u_trip_inverse (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (trip_mid_valid),
      .in_i       (trip_mid_req),
      .out_valid_o(trip_out_valid),
      .out_o      (trip_out)
  );

  // Vectors
  frame_t frames[$];
  logic [31:0] stimulus[Sides][$];
  logic [31:0] expected[Sides][$];

  function automatic void read_points(input string path, inout logic [31:0] points[$]);
    int file;
    int count;
    logic [15:0] i;
    logic [15:0] q;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    while (!$feof(file)) begin
      count = $fscanf(file, "%h %h\n", i, q);
      if (count == 2) points.push_back({i, q});
      else if (count > 0) $fatal(1, "unparsed line in %s", path);
      else break;
    end
    $fclose(file);
  endfunction

  function automatic void split(input string line, output string words[$]);
    string word;
    word = "";
    words.delete();
    for (int k = 0; k < line.len(); k++) begin
      if (line[k] == " " || line[k] == "\t" || line[k] == "\n" || line[k] == "\r") begin
        if (word.len() != 0) words.push_back(word);
        word = "";
      end else begin
        word = {word, string'(line[k])};
      end
    end
    if (word.len() != 0) words.push_back(word);
  endfunction

  function automatic void read_vectors(input string folder);
    int file;
    string line;
    int base[Sides];
    int index;
    string side;
    int shift;
    int idle;
    string name;
    int overflow;
    int fields;
    string words[$];
    file = $fopen({folder, "/frames.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/frames.txt", folder);
    base[0] = 0;
    base[1] = 0;
    while ($fgets(line, file) != 0) begin
      frame_t frame;
      if (line.len() == 0 || line[0] == "#" || line == "\n") continue;
      split(line, words);
      fields = words.size();
      if (fields < 5 || fields > 6) $fatal(1, "unparsed frame line: %s", line);
      index = words[0].atoi();
      side = words[1];
      shift = words[2].atohex();
      idle = words[3].atoi();
      name = words[fields-1];
      overflow = (fields == 6) ? words[4].atoi() : -1;
      if (side != "forward" && side != "inverse") $fatal(1, "unknown side in: %s", line);
      frame.name = name;
      frame.side = (side == "inverse") ? 1 : 0;
      frame.shift = FftStages'(shift);
      frame.idle = idle;
      frame.overflow = (fields == 6) ? overflow : -1;
      frame.base = base[frame.side];
      base[frame.side] += Points;
      frames.push_back(frame);
    end
    $fclose(file);
    read_points({folder, "/forward_in.hex"}, stimulus[0]);
    read_points({folder, "/forward_out.hex"}, expected[0]);
    read_points({folder, "/inverse_in.hex"}, stimulus[1]);
    read_points({folder, "/inverse_out.hex"}, expected[1]);
    for (int s = 0; s < Sides; s++) begin
      if (stimulus[s].size() != base[s] || expected[s].size() != base[s]) begin
        $fatal(1, "side %0d has %0d frames but %0d input and %0d output points", s,
               base[s] / Points, stimulus[s].size(), expected[s].size());
      end
    end
  endfunction

  // Results
  int frame_errors[$];
  int frame_done[$];
  int total_passed = 0;
  int total_failed = 0;

  function automatic void report(input string name, input int errors, input string detail);
    if (errors == 0) begin
      total_passed++;
      $display("PASS %s %s", name, detail);
    end else begin
      total_failed++;
      $display("FAIL %s (%0d errors) %s", name, errors, detail);
    end
  endfunction

  // Drivers
  // Inputs change at the falling edge, so each one holds for one whole
  // cycle around the rising edge that takes it.
  int pending[Sides][$];
  longint start_cycle[Sides][$];

  task automatic idle_side(input int s);
    @(negedge clk);
    in_valid[s] = 1'b0;
    in_req[s] = '0;
  endtask

  task automatic drive_frame(input int s, input int f, input int count, input bit now = 1'b0);
    for (int p = 0; p < count; p++) begin
      if (p != 0 || !now) @(negedge clk);
      if (p == 0) begin
        pending[s].push_back(f);
        start_cycle[s].push_back(cycle);
      end
      in_valid[s] = 1'b1;
      in_req[s].first = (p == 0);
      in_req[s].shift = frames[f].shift;
      in_req[s].point = stimulus[s][frames[f].base+p];
    end
  endtask

  task automatic drive_side(input int s);
    foreach (frames[f]) begin
      if (frames[f].side != s) continue;
      repeat (frames[f].idle) idle_side(s);
      drive_frame(s, f, Points);
    end
    idle_side(s);
  endtask

  // Checkers
  int position[Sides];
  int current[Sides];
  bit checking = 1'b0;

  task automatic mismatch(input int f, input string text);
    frame_errors[f]++;
    if (frame_errors[f] <= 8) $display("  ERROR %s @%0d: %s", frames[f].name, cycle, text);
  endtask

  task automatic check_side(input int s);
    int f;
    logic [31:0] want;
    forever begin
      @(negedge clk);
      if (!checking || !out_valid[s]) continue;
      if (position[s] == 0) begin
        if (pending[s].size() == 0) begin
          $display("  ERROR side %0d @%0d: output with no frame in flight", s, cycle);
          total_failed++;
          continue;
        end
        current[s] = pending[s].pop_front();
        f = current[s];
        if (cycle - start_cycle[s][0] != Latency) begin
          mismatch(f, $sformatf("latency %0d, not %0d", cycle - start_cycle[s][0], Latency));
        end
        void'(start_cycle[s].pop_front());
      end
      f = current[s];
      want = expected[s][frames[f].base+position[s]];
      if (out_rsp[s].point !== want) begin
        mismatch(f, $sformatf("point %0d is %h %h, expected %h %h", position[s],
                              out_rsp[s].point.i, out_rsp[s].point.q, want[31:16], want[15:0]));
      end
      if (out_rsp[s].first !== (position[s] == 0)) mismatch(f, $sformatf(
          "first marker %b at point %0d", out_rsp[s].first, position[s]));
      if (out_rsp[s].last !== (position[s] == Points - 1)) mismatch(f, $sformatf(
          "last marker %b at point %0d", out_rsp[s].last, position[s]));
      if (position[s] == Points - 1 && frames[f].overflow >= 0 &&
          out_rsp[s].overflow !== 1'(frames[f].overflow)) begin
        mismatch(f, $sformatf("overflow %b, expected %0d", out_rsp[s].overflow,
                              frames[f].overflow));
      end
      if (position[s] != Points - 1 && out_rsp[s].overflow !== 1'b0) begin
        mismatch(f, $sformatf("overflow set on point %0d", position[s]));
      end
      position[s]++;
      if (position[s] == Points) begin
        position[s] = 0;
        frame_done[f] = 1;
      end
    end
  endtask

  task automatic wait_drained();
    int guard;
    guard = 0;
    while ((pending[0].size() != 0 || pending[1].size() != 0 || position[0] != 0 ||
            position[1] != 0) && guard < Watchdog) begin
      @(negedge clk);
      guard++;
    end
    repeat (Latency + 16) @(negedge clk);
  endtask

  // Round trip
  logic [31:0] trip_points[$];
  int trip_position;
  int trip_max;
  real trip_square;
  int trip_count;
  int trip_errors;

  function automatic int gauss(input int sigma);
    // Sum of twelve uniforms, which has a standard deviation of 65,536
    longint sum;
    sum = 0;
    for (int k = 0; k < 12; k++) sum += longint'($urandom_range(0, 65535)) - 32768;
    sum = (sum * sigma) / 65536;
    if (sum > 32767) sum = 32767;
    if (sum < -32768) sum = -32768;
    return int'(sum);
  endfunction

  task automatic check_trip();
    int di;
    int dq;
    logic [31:0] want;
    forever begin
      @(negedge clk);
      if (!checking || !trip_out_valid) continue;
      if (trip_position >= trip_points.size()) begin
        trip_errors++;
        continue;
      end
      want = trip_points[trip_position];
      di = int'(trip_out.point.i) - int'($signed(want[31:16]));
      dq = int'(trip_out.point.q) - int'($signed(want[15:0]));
      if (di < 0) di = -di;
      if (dq < 0) dq = -dq;
      if (di > trip_max) trip_max = di;
      if (dq > trip_max) trip_max = dq;
      trip_square += real'(di * di + dq * dq);
      trip_count += 2;
      if (trip_out.first !== (trip_position % Points == 0)) trip_errors++;
      if (trip_out.overflow !== 1'b0) trip_errors++;
      trip_position++;
    end
  endtask

  task automatic run_trip();
    int assertions;
    real rms;
    assertions = tb_error_count();
    trip_max = 0;
    trip_square = 0.0;
    trip_count = 0;
    trip_errors = 0;
    trip_position = 0;
    for (int f = 0; f < TripFrames; f++) begin
      for (int p = 0; p < Points; p++) begin
        trip_points.push_back({16'(gauss(TripSigma)), 16'(gauss(TripSigma))});
      end
    end
    for (int k = 0; k < TripFrames * Points; k++) begin
      @(negedge clk);
      trip_in_valid = 1'b1;
      trip_in.first = (k % Points == 0);
      trip_in.shift = TripForwardShift;
      trip_in.point = trip_points[k];
    end
    @(negedge clk);
    trip_in_valid = 1'b0;
    repeat (2 * Latency + 16) @(negedge clk);
    rms = (trip_count == 0) ? 0.0 : $sqrt(trip_square / real'(trip_count));
    if (trip_position != TripFrames * Points) trip_errors++;
    if (rms > TripRmsLimit || trip_max > TripMaxLimit) trip_errors++;
    trip_errors += tb_error_count() - assertions;
    report("round_trip", trip_errors, $sformatf(
           "(%0d points, error %.2f LSB rms, %0d LSB at most, forward %h, inverse %h)",
           trip_position, rms, trip_max, TripForwardShift, TripInverseShift));
  endtask

  // Reset in mid-frame
  // Both FFTs hold half a frame of the first frame of their side when the
  // reset comes. The same frame then starts in the first cycle after it.
  task automatic run_reset(input int s);
    int f;
    int errors;
    int assertions;
    f = -1;
    foreach (frames[k]) if (frames[k].side == s && f < 0) f = k;
    if (f < 0) begin
      report($sformatf("reset_mid_frame_%0d", s), 1, "(no frame of this side)");
      return;
    end
    frame_errors[f] = 0;
    frame_done[f] = 0;
    checking = 1'b0;
    drive_frame(s, f, Points);
    drive_frame(s, f, Points / 2);
    @(negedge clk);
    rst_n = 1'b0;
    in_valid[s] = 1'b0;
    pending[s].delete();
    start_cycle[s].delete();
    position[s] = 0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    assertions = tb_error_count();
    checking = 1'b1;
    drive_frame(s, f, Points, 1'b1);
    idle_side(s);
    wait_drained();
    errors = frame_errors[f] + (frame_done[f] ? 0 : 1) + tb_error_count() - assertions;
    report($sformatf("reset_mid_frame_%0d", s), errors, $sformatf("(frame %s)", frames[f].name));
  endtask

  initial begin
    string folder;
    int assertions;
    for (int s = 0; s < Sides; s++) begin
      in_valid[s] = 1'b0;
      in_req[s] = '0;
      position[s] = 0;
    end
    trip_in_valid = 1'b0;
    trip_in = '0;
    if (!$value$plusargs("vectors=%s", folder)) $fatal(1, "+vectors=FOLDER is required");
    read_vectors(folder);
    foreach (frames[f]) begin
      frame_errors.push_back(0);
      frame_done.push_back(0);
    end
    $display("%0d frames from %s", frames.size(), folder);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    checking = 1'b1;
    fork
      check_side(0);
      check_side(1);
      check_trip();
    join_none

    // Listed frames on both sides at once
    assertions = tb_error_count();
    fork
      drive_side(0);
      drive_side(1);
    join
    wait_drained();
    assertions = tb_error_count() - assertions;
    foreach (frames[f]) begin
      report(frames[f].name, frame_errors[f] + (frame_done[f] ? 0 : 1), $sformatf(
             "(%s, shift %h, %0d idle)", frames[f].side ? "inverse" : "forward",
             frames[f].shift, frames[f].idle));
    end
    report("assertions_listed_frames", assertions, "");

    run_trip();
    run_reset(0);
    run_reset(1);

    $display("%0d passed, %0d failed", total_passed, total_failed);
    $finish;
  end

  initial begin
    #(64'd40_000_000);
    $display("FAIL watchdog");
    $display("%0d passed, %0d failed", total_passed, total_failed + 1);
    $finish;
  end

endmodule
