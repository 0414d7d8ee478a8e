// Loop profiles of the loop testbench, computed by the specification's gain rules

    // profile used by the pull-in tests
    int pull_in_profile = 1;

    localparam real Pi = 3.14159265358979;

    // gain field: the largest shift whose mantissa stays below 1024
    function logic [15:0] gain_field(real v);
      int unsigned m;
      if (v <= 0.0) return 16'd0;
      for (int s = 63; s >= 0; s--) begin
        m = int'($rtoi(v * (2.0 ** (s - 8)) + 0.5));
        if (v * (2.0 ** (s - 8)) < 1023.5) return {6'(s), 10'(m)};
      end
      return 16'd0;
    endfunction

    function logic [15:0] carrier_gain(real hz_per_cycle);
      return gain_field(hz_per_cycle * (2.0 ** 32) / sample_rate);
    endfunction

    function logic [15:0] code_gain(real chips_per_second);
      return gain_field(chips_per_second * (2.0 ** 34) / sample_rate);
    endfunction

    typedef struct {
      real pll_bn;        // Hz
      bit  third_order;
      real fll_bn;        // Hz, 0 for none
      real dll_bn;        // Hz
      bit  dll_second;
      real t;             // integration time the profile assumes, s
      int  tap_shift;
      int  bit_period;
      int  sync_threshold;
      int  cn0_window;
      bit  cn0_extend;
      int  lock_shift;
      int  lock_fraction;
      int  cn0_threshold;
      int  cn0_hysteresis;
    } loop_setting_t;

    function mgb_loop_profile_t make_profile(loop_setting_t g);
      mgb_loop_profile_t words;
      real wn, k1, k2, k3, c1, c2, d, ratio, am;
      int as;
      words = '0;
      d = 0.5;
      if (g.third_order) begin
        wn = g.pll_bn / 0.7845;
        k1 = 2.4 * wn;
        k2 = 1.1 * g.t * wn * wn;
        k3 = g.t * g.t * wn * wn * wn;
      end else begin
        wn = g.pll_bn / 0.53;
        k1 = 1.414 * wn;
        k2 = g.t * wn * wn;
        k3 = 0.0;
      end
      if (g.dll_second) begin
        wn = g.dll_bn / 0.53;
        c1 = 1.414 * wn * (1.0 - d / 2.0);
        c2 = g.t * wn * wn * (1.0 - d / 2.0);
      end else begin
        c1 = 4.0 * g.dll_bn * (1.0 - d / 2.0);
        c2 = 0.0;
      end
      words.word[0] = {carrier_gain(k2), carrier_gain(k1)};
      words.word[1] = {carrier_gain(4.0 * g.fll_bn), carrier_gain(k3)};
      words.word[2] = {code_gain(c2), code_gain(c1)};
      ratio = 1.0 / 1540.0;
      as = 63;
      while (as > 8 && ratio * (2.0 ** (16 + as)) >= 16777215.5) as--;
      am = ratio * (2.0 ** (16 + as));
      words.word[3] = {2'd0, 6'(as), 24'($rtoi(am + 0.5))};
      words.word[4] = {2'd0, g.cn0_extend, 5'd0, 6'(g.lock_fraction), 3'(g.lock_shift), 3'(g.cn0_window),
                       4'(g.sync_threshold), 5'(g.bit_period), 3'(g.tap_shift)};
      words.word[5] = {4'd0, 4'(g.cn0_hysteresis), 8'(g.cn0_threshold),
                       16'($rtoi(-10.0 * $log10(g.t) * 256.0 + 0.5))};
      return words;
    endfunction

    function loop_setting_t tracking_setting();
      loop_setting_t g;
      g.pll_bn = 15.0;
      g.third_order = 1'b0;
      g.fll_bn = 0.0;
      g.dll_bn = 1.0;
      g.dll_second = 1'b0;
      g.t = 0.001;
      g.tap_shift = 0;
      g.bit_period = 20;
      g.sync_threshold = 8;
      g.cn0_window = 5;
      g.cn0_extend = 1'b1;
      g.lock_shift = 4;
      g.lock_fraction = 38;
      g.cn0_threshold = 32;
      g.cn0_hysteresis = 3;
      return g;
    endfunction

    // 0 and 1 are the specification's tracking and pull-in examples
    function mgb_loop_profile_t profile_for(int p);
      loop_setting_t g;
      g = tracking_setting();
      case (p)
        1: g.fll_bn = 10.0;
        2: begin
          g.pll_bn = 18.0;
          g.third_order = 1'b1;
          g.fll_bn = 4.0;
          g.dll_second = 1'b1;
          g.dll_bn = 2.0;
        end
        3: begin
          g.pll_bn = 25.0;
          g.cn0_window = 3;
          g.sync_threshold = 4;
          g.lock_shift = 2;
        end
        4: begin
          g.pll_bn = 10.0;
          g.dll_bn = 0.5;
          g.cn0_window = 7;
          g.lock_shift = 7;
          g.lock_fraction = 50;
        end
        5: begin
          g.tap_shift = 3;
          g.bit_period = 10;
          g.sync_threshold = 15;
          g.cn0_window = 0;
          g.cn0_threshold = 45;
          g.cn0_hysteresis = 15;
        end
        6: begin
          g.t = 0.002;
          g.tap_shift = 1;
          g.bit_period = 2;
          g.sync_threshold = 1;
          g.lock_fraction = 0;
        end
        7: begin
          g.bit_period = 0;
          g.fll_bn = 2.0;
          g.third_order = 1'b1;
          g.dll_second = 1'b1;
          g.lock_fraction = 63;
          g.cn0_window = 1;
        end
        default: ;
      endcase
      return make_profile(g);
    endfunction

    // random words keep the aiding shift at 8 or more, the FLL window field at 0 to 4 and the FLL
    // gain shift at the window or more (a field of 1 acts as 2), as the specification requires
    function mgb_loop_profile_t legal_profile(mgb_loop_profile_t words);
      logic [2:0] window;
      if (words.word[3][29:24] < 6'd8) words.word[3][29:24] = words.word[3][29:24] + 6'd8;
      if (words.word[4][28:26] > 3'd4) words.word[4][28:26] = words.word[4][28:26] - 3'd4;
      window = (words.word[4][28:26] == 3'd1) ? 3'd2 : words.word[4][28:26];
      if (words.word[1][31:26] < 6'(window)) begin
        words.word[4][28:26] = (words.word[1][28:26] == 3'd1) ? 3'd0 : words.word[1][28:26];
      end
      return words;
    endfunction

    // the computation above must give the specification's example words
    function void check_profile_examples();
      mgb_loop_profile_t words;
      logic [31:0] expected[6] = '{
          32'h2EA0_160D, 32'h0000_0000, 32'h0000_1E75, 32'h12AA_392F, 32'h209A_58A0, 32'h0320_1E00
      };
      words = profile_for(0);
      for (int k = 0; k < 6; k++) begin
        if (words.word[k] !== expected[k]) begin
          fail($sformatf("tracking profile word %0d %08x, the specification's example has %08x", k,
                         words.word[k], expected[k]));
        end
      end
      words = profile_for(1);
      if (words.word[1] !== 32'h160C_0000) begin
        fail($sformatf("pull-in profile word 1 %08x, the specification's example has 160c0000",
                       words.word[1]));
      end
    endfunction
