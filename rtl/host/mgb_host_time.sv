// Pulse and measurement-epoch registers of the host interface
module mgb_host_time (
    input  logic                           clk_i,
    // The assertions' disable iff reads rst_ni as a synchronous signal
    // verilator lint_off SYNCASYNCNET
    input  logic                           rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                           write_i,
    input  mgb_host_pkg::target_e          write_target_i,
    input  logic                    [31:0] write_data_i,
    input  mgb_host_pkg::target_e          read_target_i,
    output logic                    [31:0] read_data_o,
    input  logic                           pulse_ready_i,
    output mgb_pkg::mgb_pulse_cfg_t        pulse_cfg_o,
    output logic                           epoch_load_o,
    output logic                           epoch_stop_o,
    output mgb_pkg::mgb_epoch_cfg_t        epoch_cfg_o,
    output logic                    [31:0] epoch_period_o,
    input  logic                           epoch_enabled_i
);

  import mgb_pkg::*;
  import mgb_host_pkg::*;

  logic [SampleIndexWidth-1:0] pulse_target_q;
  logic [31:0] pulse_width_q;
  logic [31:0] pulse_period_q;
  logic pulse_enable_q;
  logic [SampleIndexWidth-1:0] epoch_start_q;
  logic [31:0] epoch_period_q;
  logic epoch_load_q;
  logic epoch_stop_q;

  // Register writes
  // A PULSE_CTRL write while the previous settings cross is refused, so the
  // enable is taken only with pulse_ready_i.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pulse_target_q <= '0;
      pulse_width_q  <= '0;
      pulse_period_q <= '0;
      pulse_enable_q <= 1'b0;
      epoch_start_q  <= '0;
      epoch_period_q <= '0;
      epoch_load_q   <= 1'b0;
      epoch_stop_q   <= 1'b0;
    end else begin
      epoch_load_q <= 1'b0;
      epoch_stop_q <= 1'b0;
      if (write_i) begin
        unique case (write_target_i)
          TgtPulseTargetLo: pulse_target_q[31:0] <= write_data_i;
          TgtPulseTargetHi: pulse_target_q[63:32] <= write_data_i;
          TgtPulseWidth: pulse_width_q <= write_data_i;
          TgtPulsePeriod: pulse_period_q <= write_data_i;
          TgtPulseCtrl: if (pulse_ready_i) pulse_enable_q <= write_data_i[PulseEnableBit];
          TgtEpochStartLo: epoch_start_q[31:0] <= write_data_i;
          TgtEpochStartHi: epoch_start_q[63:32] <= write_data_i;
          TgtEpochPeriod: epoch_period_q <= write_data_i;
          TgtEpochCtrl: begin
            epoch_load_q <= write_data_i[EpochEnableBit];
            epoch_stop_q <= !write_data_i[EpochEnableBit];
          end
          default: ;
        endcase
      end
    end
  end

  // Register reads
  always_comb begin
    read_data_o = '0;
    unique case (read_target_i)
      TgtPulseTargetLo: read_data_o = pulse_target_q[31:0];
      TgtPulseTargetHi: read_data_o = pulse_target_q[63:32];
      TgtPulseWidth:    read_data_o = pulse_width_q;
      TgtPulsePeriod:   read_data_o = pulse_period_q;
      TgtPulseCtrl: begin
        read_data_o[PulseEnableBit] = pulse_enable_q;
        read_data_o[PulseBusyBit]   = !pulse_ready_i;
      end
      TgtEpochStartLo:  read_data_o = epoch_start_q[31:0];
      TgtEpochStartHi:  read_data_o = epoch_start_q[63:32];
      TgtEpochPeriod:   read_data_o = epoch_period_q;
      TgtEpochCtrl:     read_data_o[EpochEnableBit] = epoch_enabled_i;
      default:          ;
    endcase
  end

  always_comb begin
    pulse_cfg_o        = '0;
    pulse_cfg_o.enable = pulse_enable_q;
    pulse_cfg_o.target = pulse_target_q;
    pulse_cfg_o.width  = pulse_width_q;
    pulse_cfg_o.period = pulse_period_q;
    epoch_cfg_o        = '0;
    epoch_cfg_o.start  = epoch_start_q;
    epoch_cfg_o.period = epoch_period_q;
  end

  assign epoch_load_o   = epoch_load_q;
  assign epoch_stop_o   = epoch_stop_q;
  assign epoch_period_o = epoch_period_q;

`ifndef SYNTHESIS
  // A schedule is loaded or stopped, never both
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({epoch_load_o, epoch_stop_o}));
`endif

endmodule
