// Loop profiles of the host interface, eight words of eight profiles in flops
module mgb_host_profiles #(
    parameter int unsigned NumProfiles = mgb_pkg::NumProfiles,
    parameter type profile_t = mgb_pkg::mgb_loop_profile_t
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic                       write_i,
    input  logic     [            2:0] write_profile_i,
    input  logic     [            2:0] write_word_i,
    input  logic     [           31:0] write_data_i,
    input  logic     [            2:0] read_profile_i,
    input  logic     [            2:0] read_word_i,
    output logic     [           31:0] read_data_o,
    output profile_t [NumProfiles-1:0] profiles_o
);

  profile_t [NumProfiles-1:0] profile_q;

  // Register writes
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      profile_q <= '0;
    end else if (write_i && 32'(write_profile_i) < NumProfiles) begin
      profile_q[write_profile_i].word[write_word_i] <= write_data_i;
    end
  end

  assign profiles_o = profile_q;

  // Register reads
  always_comb begin
    read_data_o = '0;
    if (32'(read_profile_i) < NumProfiles) begin
      read_data_o = profile_q[read_profile_i].word[read_word_i];
    end
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(profiles_o));
`endif

endmodule
