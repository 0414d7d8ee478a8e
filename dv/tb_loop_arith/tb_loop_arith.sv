// Self-check bench of the loop engine arithmetic units against tb_loop_arith_ref.cpp
module tb_loop_arith;

  // Latencies and bounds of the loop engine specification
  localparam int CordicLatency = 17;
  localparam int MacLatency = 4;
  localparam int RecipLatency = 3;
  localparam int LogLatency = 6;
  localparam real LogErrorBound = 0.557;
  localparam real NewtonLow = -6.01e-5;
  localparam real NewtonHigh = 1.7e-7;

  // Sanity bounds of the CORDIC against atan2 and the radius, for radii of at
  // least 2^16. The sixteen rounded angle constants and the residual angle
  // give at most 8.5 units, and each truncating shift at most one LSB in x
  // and y, which the gain of 1.65 enlarges to at most 32 LSB in all.
  localparam real CordicAngleFloor = 8.5;
  localparam real CordicLsbBound = 32.0;
  localparam real CordicUnitsPerRadian = 65536.0 / 6.283185307179586;
  localparam real CordicGain = 1.6467602581210654;

  import "DPI-C" function void ref_cordic(
    input  int x,
    input  int y,
    input  int four_quadrant,
    output int angle,
    output int magnitude
  );
  import "DPI-C" function void ref_cordic_error(
    input  int  x,
    input  int  y,
    input  int  four_quadrant,
    input  int  angle,
    input  int  magnitude,
    output real angle_error,
    output real magnitude_error
  );
  import "DPI-C" function longint ref_mac(
    input longint a,
    input longint b,
    input longint c,
    input int shift
  );
  import "DPI-C" function void ref_recip(
    input longint operand,
    output int zero,
    output int position,
    output int mantissa,
    output int seed
  );
  import "DPI-C" function void ref_log(
    input longint value,
    output int zero,
    output int level
  );
  import "DPI-C" function real ref_log_error(
    input longint value,
    input int level
  );
  import "DPI-C" function real ref_log_worst_error();

  // Clock, reset and cycle count
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #1 clk = !clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Units
  logic cordic_in_valid = 1'b0;
  logic [23:0] cordic_x = '0;
  logic [23:0] cordic_y = '0;
  logic cordic_four_quadrant = 1'b0;
  logic [7:0] cordic_tag = '0;
  logic cordic_out_valid;
  logic [15:0] cordic_angle;
  logic [26:0] cordic_magnitude;
  logic [7:0] cordic_out_tag;

  mgb_loop_cordic u_cordic (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .in_valid_i     (cordic_in_valid),
      .x_i            (cordic_x),
      .y_i            (cordic_y),
      .four_quadrant_i(cordic_four_quadrant),
      .tag_i          (cordic_tag),
      .out_valid_o    (cordic_out_valid),
      .angle_o        (cordic_angle),
      .magnitude_o    (cordic_magnitude),
      .tag_o          (cordic_out_tag)
  );

  logic mac_in_valid = 1'b0;
  logic [24:0] mac_a = '0;
  logic [24:0] mac_b = '0;
  logic [63:0] mac_c = '0;
  logic [5:0] mac_shift = '0;
  logic [7:0] mac_tag = '0;
  logic mac_out_valid;
  logic [63:0] mac_result;
  logic [7:0] mac_out_tag;

  mgb_loop_mac u_mac (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (mac_in_valid),
      .a_i        (mac_a),
      .b_i        (mac_b),
      .c_i        (mac_c),
      .shift_i    (mac_shift),
      .tag_i      (mac_tag),
      .out_valid_o(mac_out_valid),
      .result_o   (mac_result),
      .tag_o      (mac_out_tag)
  );

  logic recip_in_valid = 1'b0;
  logic [47:0] recip_operand = '0;
  logic [7:0] recip_tag = '0;
  logic recip_out_valid;
  logic recip_zero;
  logic [5:0] recip_position;
  logic [16:0] recip_mantissa;
  logic [15:0] recip_seed;
  logic [7:0] recip_out_tag;

  mgb_loop_recip u_recip (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (recip_in_valid),
      .operand_i  (recip_operand),
      .tag_i      (recip_tag),
      .out_valid_o(recip_out_valid),
      .zero_o     (recip_zero),
      .position_o (recip_position),
      .mantissa_o (recip_mantissa),
      .seed_o     (recip_seed),
      .tag_o      (recip_out_tag)
  );

  logic log_in_valid = 1'b0;
  logic [47:0] log_value = '0;
  logic [7:0] log_tag = '0;
  logic log_out_valid;
  logic log_zero;
  logic [15:0] log_level;
  logic [7:0] log_out_tag;

  mgb_loop_log u_log (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (log_in_valid),
      .value_i    (log_value),
      .tag_i      (log_tag),
      .out_valid_o(log_out_valid),
      .zero_o     (log_zero),
      .level_o    (log_level),
      .tag_o      (log_out_tag)
  );

  // Newton step on two MACs behind the reciprocal unit, with the seed and
  // mantissa carried in a wide tag
  typedef struct packed {
    logic [16:0] mantissa;
    logic [15:0] seed;
    logic [7:0]  id;
  } newton_tag_t;

  newton_tag_t first_tag;
  newton_tag_t first_out_tag;
  newton_tag_t second_out_tag;
  logic first_out_valid;
  logic [63:0] first_result;
  logic second_out_valid;
  logic [63:0] second_result;

  assign first_tag = '{mantissa: recip_mantissa, seed: recip_seed, id: recip_out_tag};

  mgb_loop_mac #(
      .tag_t(newton_tag_t)
  ) u_newton_first (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (recip_out_valid),
      .a_i        (25'(recip_mantissa)),
      .b_i        (-25'(recip_seed)),
      .c_i        (64'd1 << 24),
      .shift_i    (6'd8),
      .tag_i      (first_tag),
      .out_valid_o(first_out_valid),
      .result_o   (first_result),
      .tag_o      (first_out_tag)
  );

  mgb_loop_mac #(
      .tag_t(newton_tag_t)
  ) u_newton_second (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .in_valid_i (first_out_valid),
      .a_i        (25'(first_out_tag.seed)),
      .b_i        (first_result[24:0]),
      .c_i        ('0),
      .shift_i    (6'd15),
      .tag_i      (first_out_tag),
      .out_valid_o(second_out_valid),
      .result_o   (second_result),
      .tag_o      (second_out_tag)
  );

  // Expected results, in issue order
  typedef struct {
    longint issue;
    logic [7:0] id;
    int x;
    int y;
    int four_quadrant;
    int angle;
    int magnitude;
  } cordic_expect_t;

  typedef struct {
    longint issue;
    logic [7:0] id;
    longint result;
  } mac_expect_t;

  typedef struct {
    longint issue;
    logic [7:0] id;
    longint operand;
    int zero;
    int position;
    int mantissa;
    int seed;
  } recip_expect_t;

  typedef struct {
    longint issue;
    logic [7:0] id;
    longint operand;
    int mantissa;
    longint estimate;
    longint refined;
  } newton_expect_t;

  typedef struct {
    longint issue;
    logic [7:0] id;
    longint value;
    int zero;
    int level;
  } log_expect_t;

  cordic_expect_t cordic_queue[$];
  mac_expect_t mac_queue[$];
  recip_expect_t recip_queue[$];
  newton_expect_t first_queue[$];
  newton_expect_t second_queue[$];
  log_expect_t log_queue[$];

  int errors = 0;
  int checks = 0;
  int total_passed = 0;
  int total_failed = 0;
  logic [7:0] next_id = '0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("  mismatch at cycle %0d: %s", cycle, message);
    end
  endfunction

  // Monitors
  always @(posedge clk) begin
    if (rst_n && cordic_out_valid) begin
      if (cordic_queue.size() == 0) begin
        fail("CORDIC result with nothing in flight");
      end else begin
        cordic_expect_t e;
        real angle_error;
        real magnitude_error;
        real radius;
        e = cordic_queue.pop_front();
        checks++;
        if (cycle - e.issue != CordicLatency || cordic_out_tag != e.id ||
            int'(cordic_angle) != e.angle || int'(cordic_magnitude) != e.magnitude) begin
          fail($sformatf(
               "CORDIC x %0d y %0d four_quadrant %0d: expected angle %0d magnitude %0d tag %0d after %0d, seen %0d %0d tag %0d after %0d",
               e.x,
               e.y,
               e.four_quadrant,
               e.angle,
               e.magnitude,
               e.id,
               CordicLatency,
               cordic_angle,
               cordic_magnitude,
               cordic_out_tag,
               cycle - e.issue
               ));
        end
        radius = $sqrt(real'(longint'(e.x) * e.x + longint'(e.y) * e.y));
        if (radius >= 65536.0) begin
          ref_cordic_error(e.x, e.y, e.four_quadrant, int'(cordic_angle), int'(cordic_magnitude),
                           angle_error, magnitude_error);
          if (angle_error > CordicAngleFloor + CordicUnitsPerRadian * CordicLsbBound /
              (CordicGain * radius) || magnitude_error > CordicLsbBound) begin
            fail($sformatf(
                 "CORDIC x %0d y %0d: angle error %f, magnitude error %f",
                 e.x,
                 e.y,
                 angle_error,
                 magnitude_error
                 ));
          end
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && mac_out_valid) begin
      if (mac_queue.size() == 0) begin
        fail("MAC result with nothing in flight");
      end else begin
        mac_expect_t e;
        e = mac_queue.pop_front();
        checks++;
        if (cycle - e.issue != MacLatency || mac_out_tag != e.id || mac_result != e.result) begin
          fail($sformatf(
               "MAC: expected %0d tag %0d after %0d, seen %0d tag %0d after %0d",
               e.result,
               e.id,
               MacLatency,
               $signed(
                   mac_result
               ),
               mac_out_tag,
               cycle - e.issue
               ));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && recip_out_valid) begin
      if (recip_queue.size() == 0) begin
        fail("reciprocal result with nothing in flight");
      end else begin
        recip_expect_t e;
        e = recip_queue.pop_front();
        checks++;
        if (cycle - e.issue != RecipLatency || recip_out_tag != e.id ||
            recip_zero != e.zero[0] || int'(recip_position) != e.position ||
            int'(recip_mantissa) != e.mantissa || int'(recip_seed) != e.seed) begin
          fail($sformatf(
               "reciprocal of %0d: expected zero %0d p %0d m %0d seed %0d after %0d, seen %0d %0d %0d %0d after %0d",
               e.operand,
               e.zero,
               e.position,
               e.mantissa,
               e.seed,
               RecipLatency,
               recip_zero,
               recip_position,
               recip_mantissa,
               recip_seed,
               cycle - e.issue
               ));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && first_out_valid) begin
      if (first_queue.size() == 0) begin
        fail("Newton estimate with nothing in flight");
      end else begin
        newton_expect_t e;
        e = first_queue.pop_front();
        checks++;
        if (cycle - e.issue != RecipLatency + MacLatency || first_out_tag.id != e.id || $signed(
                first_result
            ) != e.estimate) begin
          fail($sformatf(
               "Newton estimate for %0d: expected %0d, seen %0d",
               e.operand,
               e.estimate,
               $signed(
                   first_result
               )
               ));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && second_out_valid) begin
      if (second_queue.size() == 0) begin
        fail("Newton result with nothing in flight");
      end else begin
        newton_expect_t e;
        real relative;
        e = second_queue.pop_front();
        checks++;
        if (cycle - e.issue != RecipLatency + 2 * MacLatency || second_out_tag.id != e.id ||
            $signed(
                second_result
            ) != e.refined) begin
          fail($sformatf(
               "Newton result for %0d: expected %0d, seen %0d",
               e.operand,
               e.refined,
               $signed(
                   second_result
               )
               ));
        end
        relative = real'($signed(second_result)) * real'(e.mantissa) / (2.0 ** 39) - 1.0;
        if (relative < NewtonLow || relative > NewtonHigh) begin
          fail($sformatf("Newton result for %0d: relative error %e", e.operand, relative));
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && log_out_valid) begin
      if (log_queue.size() == 0) begin
        fail("logarithm result with nothing in flight");
      end else begin
        log_expect_t e;
        real error;
        e = log_queue.pop_front();
        checks++;
        if (cycle - e.issue != LogLatency || log_out_tag != e.id || log_zero != e.zero[0] ||
            int'(log_level) != e.level) begin
          fail($sformatf(
               "logarithm of %0d: expected zero %0d level %0d after %0d, seen %0d %0d after %0d",
               e.value,
               e.zero,
               e.level,
               LogLatency,
               log_zero,
               log_level,
               cycle - e.issue
               ));
        end
        if (e.value != 0) begin
          error = ref_log_error(e.value, int'(log_level));
          if (error > LogErrorBound) begin
            fail($sformatf("logarithm of %0d: error %f units", e.value, error));
          end
        end
      end
    end
  end

  // Drivers, each called right after a falling edge for one cycle of issue
  task automatic issue_cordic(int x, int y, bit four_quadrant);
    cordic_expect_t e;
    e.issue = cycle;
    e.id = next_id;
    e.x = x;
    e.y = y;
    e.four_quadrant = int'(four_quadrant);
    ref_cordic(x, y, int'(four_quadrant), e.angle, e.magnitude);
    cordic_in_valid = 1'b1;
    cordic_x = 24'(x);
    cordic_y = 24'(y);
    cordic_four_quadrant = four_quadrant;
    cordic_tag = next_id;
    next_id++;
    if (rst_n) cordic_queue.push_back(e);
  endtask

  task automatic issue_mac(longint a, longint b, longint c, int shift);
    mac_expect_t e;
    e.issue = cycle;
    e.id = next_id;
    e.result = ref_mac(a, b, c, shift);
    mac_in_valid = 1'b1;
    mac_a = 25'(a);
    mac_b = 25'(b);
    mac_c = 64'(c);
    mac_shift = 6'(shift);
    mac_tag = next_id;
    next_id++;
    if (rst_n) mac_queue.push_back(e);
  endtask

  task automatic issue_recip(longint operand);
    recip_expect_t  e;
    newton_expect_t n;
    e.issue = cycle;
    e.id = next_id;
    e.operand = operand;
    ref_recip(operand, e.zero, e.position, e.mantissa, e.seed);
    n.issue = cycle;
    n.id = next_id;
    n.operand = operand;
    n.mantissa = e.mantissa;
    n.estimate = ref_mac(longint'(e.mantissa), -longint'(e.seed), 64'd1 << 24, 8);
    n.refined = ref_mac(longint'(e.seed), n.estimate, 0, 15);
    recip_in_valid = 1'b1;
    recip_operand = 48'(operand);
    recip_tag = next_id;
    next_id++;
    if (rst_n) begin
      recip_queue.push_back(e);
      first_queue.push_back(n);
      second_queue.push_back(n);
    end
  endtask

  task automatic issue_log(longint value);
    log_expect_t e;
    e.issue = cycle;
    e.id = next_id;
    e.value = value;
    ref_log(value, e.zero, e.level);
    log_in_valid = 1'b1;
    log_value = 48'(value);
    log_tag = next_id;
    next_id++;
    if (rst_n) log_queue.push_back(e);
  endtask

  task automatic idle_inputs();
    cordic_in_valid = 1'b0;
    mac_in_valid = 1'b0;
    recip_in_valid = 1'b0;
    log_in_valid = 1'b0;
  endtask

  // One cycle of issue, then the inputs go idle unless the next call drives them
  task automatic next_cycle(int gap_percent);
    @(negedge clk);
    idle_inputs();
    while ($urandom_range(
        99
    ) < gap_percent) begin
      @(negedge clk);
    end
  endtask

  task automatic drain();
    @(negedge clk);
    idle_inputs();
    repeat (CordicLatency + RecipLatency + 2 * MacLatency + 4) @(negedge clk);
  endtask

  // Random operands, with a random bit length so that small values are common
  function automatic longint random_signed(int width);
    int bits;
    longint value;
    bits  = $urandom_range(width, 1);
    value = longint'({$urandom, $urandom});
    value = value <<< (64 - bits);
    return value >>> (64 - bits);
  endfunction

  function automatic longint random_unsigned(int width);
    int bits;
    longint value;
    bits  = $urandom_range(width, 0);
    value = longint'({$urandom, $urandom});
    return bits == 0 ? 0 : longint'(64'(value) >> (64 - bits));
  endfunction

  // Tests
  task automatic cordic_corner();
    int values[] = '{
        0,
        1,
        -1,
        2,
        -2,
        3,
        1000,
        -1000,
        8388607,
        -8388608,
        8388606,
        -8388607,
        4194304,
        -4194304,
        16,
        -16
    };
    foreach (values[i]) begin
      foreach (values[j]) begin
        for (int q = 0; q < 2; q++) begin
          @(negedge clk);
          issue_cordic(values[i], values[j], q[0]);
        end
      end
    end
    drain();
  endtask

  task automatic cordic_random(int count);
    for (int n = 0; n < count; n++) begin
      next_cycle(10);
      issue_cordic(int'(random_signed(24)), int'(random_signed(24)), $urandom_range(1) == 1);
    end
    drain();
  endtask

  task automatic mac_corner();
    longint operands[] = '{
        0,
        1,
        -1,
        2,
        -2,
        3,
        -3,
        16777215,
        -16777216,
        16777214,
        -16777215,
        4096,
        8192,
        -8192
    };
    longint addends[] = '{0, 1, -1, 64'h7FFF_FFFF_FFFF_FFFF, 64'h8000_0000_0000_0000};
    int shifts[] = '{0, 1, 2, 12, 13, 24, 47, 48, 49, 50, 51, 63};
    foreach (operands[i]) begin
      foreach (operands[j]) begin
        foreach (addends[k]) begin
          foreach (shifts[s]) begin
            @(negedge clk);
            issue_mac(operands[i], operands[j], addends[k], shifts[s]);
          end
        end
      end
    end
    drain();
  endtask

  task automatic mac_random(int count);
    for (int n = 0; n < count; n++) begin
      next_cycle(10);
      issue_mac(random_signed(25), random_signed(25), random_signed(64), int'($urandom_range(63)));
    end
    drain();
  endtask

  task automatic recip_corner();
    @(negedge clk);
    issue_recip(0);
    for (int k = 0; k < 48; k++) begin
      @(negedge clk);
      issue_recip(longint'(64'd1 << k));
      @(negedge clk);
      issue_recip(longint'((64'd1 << (k + 1)) - 1));
      @(negedge clk);
      issue_recip(longint'((64'd1 << k) + 1));
      @(negedge clk);
      issue_recip(longint'((64'd3 << k) & 64'hFFFF_FFFF_FFFF));
    end
    drain();
  endtask

  task automatic recip_random(int count);
    for (int n = 0; n < count; n++) begin
      next_cycle(10);
      issue_recip(random_unsigned(48));
    end
    drain();
  endtask

  // Every mantissa once, at a random position
  task automatic newton_every_mantissa();
    for (int f = 0; f < 65536; f++) begin
      int p;
      p = int'($urandom_range(47, 16));
      @(negedge clk);
      issue_recip(
          longint'(((64'd65536 + 64'(f)) << (p - 16)) |
                           (64'($urandom) & ((64'd1 << (p - 16)) - 1))));
    end
    drain();
  endtask

  task automatic log_corner();
    @(negedge clk);
    issue_log(0);
    for (int k = 0; k < 48; k++) begin
      @(negedge clk);
      issue_log(longint'(64'd1 << k));
      @(negedge clk);
      issue_log(longint'((64'd1 << (k + 1)) - 1));
      @(negedge clk);
      issue_log(longint'((64'd1 << k) + 1));
    end
    drain();
  endtask

  task automatic log_random(int count);
    for (int n = 0; n < count; n++) begin
      next_cycle(10);
      issue_log(random_unsigned(48));
    end
    drain();
  endtask

  task automatic log_error_bound();
    real worst;
    worst = ref_log_worst_error();
    $display("  worst logarithm error of the rules: %.4f units of 1/256 dB", worst);
    checks++;
    if (worst < 0.0 || worst > LogErrorBound) begin
      fail($sformatf("worst logarithm error %f above %f", worst, LogErrorBound));
    end
  endtask

  // Reset asserted in mid-traffic with operations issued throughout. Nothing
  // issued before or during the reset may come out, and an operation issued
  // in the first cycle after the reset must come out on time.
  task automatic reset_in_traffic(int rounds);
    for (int round = 0; round < rounds; round++) begin
      for (int n = 0; n < int'($urandom_range(30, 1)); n++) begin
        @(negedge clk);
        issue_cordic(int'(random_signed(24)), int'(random_signed(24)), 1'b1);
        issue_mac(random_signed(25), random_signed(25), random_signed(64), 5);
        issue_recip(random_unsigned(48));
        issue_log(random_unsigned(48));
      end
      #0.5 rst_n = 1'b0;
      cordic_queue.delete();
      mac_queue.delete();
      recip_queue.delete();
      first_queue.delete();
      second_queue.delete();
      log_queue.delete();
      repeat (int'($urandom_range(
          3, 1
      ))) begin
        @(negedge clk);
        issue_cordic(int'(random_signed(24)), int'(random_signed(24)), 1'b1);
        issue_mac(random_signed(25), random_signed(25), random_signed(64), 5);
        issue_recip(random_unsigned(48));
        issue_log(random_unsigned(48));
        checks++;
        if (cordic_out_valid || mac_out_valid || recip_out_valid || log_out_valid ||
            first_out_valid || second_out_valid) begin
          fail("result during reset");
        end
      end
      @(negedge clk);
      idle_inputs();
      rst_n = 1'b1;
      issue_cordic(int'(random_signed(24)), int'(random_signed(24)), 1'b0);
      issue_mac(random_signed(25), random_signed(25), random_signed(64), 7);
      issue_recip(random_unsigned(48));
      issue_log(random_unsigned(48));
      drain();
      checks++;
      if (cordic_queue.size() != 0 || mac_queue.size() != 0 || recip_queue.size() != 0 ||
          first_queue.size() != 0 || second_queue.size() != 0 || log_queue.size() != 0) begin
        fail("operation issued after the reset did not come out");
      end
    end
  endtask

  task automatic run_test(string name);
    errors = 0;
    checks = 0;
    case (name)
      "cordic_corner": cordic_corner();
      "cordic_random": cordic_random(200000);
      "mac_corner": mac_corner();
      "mac_random": mac_random(200000);
      "recip_corner": recip_corner();
      "recip_random": recip_random(100000);
      "newton_every_mantissa": newton_every_mantissa();
      "log_corner": log_corner();
      "log_random": log_random(200000);
      "log_error_bound": log_error_bound();
      "reset_in_traffic": reset_in_traffic(50);
      default: fail($sformatf("unknown test %s", name));
    endcase
    if (cordic_queue.size() + mac_queue.size() + recip_queue.size() + first_queue.size() +
        second_queue.size() + log_queue.size() != 0) begin
      fail("results missing at the end of the test");
    end
    if (errors == 0 && checks > 0) begin
      $display("PASS %s (%0d results checked)", name, checks);
      total_passed++;
    end else begin
      $display("FAIL %s (%0d errors, %0d results checked)", name, errors, checks);
      total_failed++;
    end
  endtask

  initial begin
    string tests;
    string names[$];
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    if ($value$plusargs("tests=%s", tests)) begin
      int start = 0;
      for (int i = 0; i <= tests.len(); i++) begin
        if (i == tests.len() || tests[i] == ",") begin
          names.push_back(tests.substr(start, i - 1));
          start = i + 1;
        end
      end
    end else begin
      names = '{
          "cordic_corner",
          "cordic_random",
          "mac_corner",
          "mac_random",
          "recip_corner",
          "recip_random",
          "newton_every_mantissa",
          "log_corner",
          "log_random",
          "log_error_bound",
          "reset_in_traffic"
      };
    end

    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    foreach (names[i]) begin
      run_test(names[i]);
    end
    $display("%0d passed, %0d failed", total_passed, total_failed);
    if (total_failed != 0 || total_passed == 0) begin
      $fatal(1, "tb_loop_arith failed");
    end
    $finish;
  end

endmodule
