// Channel flag and status registers of the host interface
module mgb_host_channels #(
    parameter int unsigned NumChannels = 64,
    parameter int unsigned NumCommits  = 8
) (
    input  logic                                        clk_i,
    // The assertions' disable iff reads rst_ni as a synchronous signal
    // verilator lint_off SYNCASYNCNET
    input  logic                                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                        write_i,
    input  mgb_host_pkg::target_e                       write_target_i,
    input  logic                      [           31:0] write_data_i,
    input  logic                                        capture_i,
    input  logic                      [            5:0] capture_channel_i,
    input  mgb_host_pkg::target_e                       read_target_i,
    output logic                      [           31:0] read_data_o,
    input  mgb_pkg::mgb_chan_status_t [NumChannels-1:0] chan_status_i,
    input  logic                      [NumChannels-1:0] chan_enable_i,
    input  logic                      [NumChannels-1:0] chan_error_i,
    input  logic                      [ NumCommits-1:0] commit_used_i,
    output logic                      [NumChannels-1:0] chan_error_clear_o
);

  import mgb_pkg::*;
  import mgb_host_pkg::*;

  logic [NumChannels-1:0] chan_error_clear_q;
  logic [NumChannels-1:0] chan_error_clear_next;
  logic [CommitStatusWidth-1:0] commits_in_use_q;
  logic [31:0] status_q;
  logic [31:0] status_word;
  mgb_chan_status_t status;
  logic [63:0] error_word;
  logic [63:0] enable_word;

  // Error flags, write one to clear
  always_comb begin
    for (int c = 0; c < NumChannels; c++) begin
      chan_error_clear_next[c] = write_i && write_data_i[c%32] &&
          write_target_i == (c < 32 ? TgtChanErrorLo : TgtChanErrorHi);
    end
  end

  // CHAN_STATUS is taken in the decode cycle of the read
  always_comb begin
    status = 32'(capture_channel_i) < NumChannels ? chan_status_i[capture_channel_i] : '0;
    status_word = '0;
    status_word[ChanStatusEnabledBit] = status.enabled;
    status_word[ChanStatusErrorBit] = status.error;
    status_word[ChanStatusCommitBit] = status.commit_pending;
    status_word[ChanStatusCommandBit] = status.command_pending;
    status_word[ChanStatusHwLoopBit] = status.hw_loop;
    status_word[ChanStatusGenerationShift+:GenerationWidth] = status.generation;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chan_error_clear_q <= '0;
      commits_in_use_q   <= '0;
      status_q           <= '0;
    end else begin
      chan_error_clear_q <= chan_error_clear_next;
      commits_in_use_q   <= CommitStatusWidth'($countones(commit_used_i));
      if (capture_i) status_q <= status_word;
    end
  end

  // Register reads
  assign error_word  = 64'(chan_error_i);
  assign enable_word = 64'(chan_enable_i);

  always_comb begin
    read_data_o = '0;
    unique case (read_target_i)
      TgtChanErrorLo:  read_data_o = error_word[31:0];
      TgtChanErrorHi:  read_data_o = error_word[63:32];
      TgtChanEnableLo: read_data_o = enable_word[31:0];
      TgtChanEnableHi: read_data_o = enable_word[63:32];
      TgtCommitStatus: read_data_o = 32'(commits_in_use_q);
      TgtChanStatus:   read_data_o = status_q;
      default:         ;
    endcase
  end

  assign chan_error_clear_o = chan_error_clear_q;

`ifndef SYNTHESIS
  // A clear reaches only the channels whose bits were written as one
  assert property (@(posedge clk_i) disable iff (!rst_ni) !write_i |=> chan_error_clear_o == '0);

  // COMMIT_STATUS holds the count of every entry without wrapping
  if (NumCommits > 2 ** CommitStatusWidth - 1) begin : gen_commit_status_check
    $error("mgb_host_channels: COMMIT_STATUS is too narrow for NumCommits");
  end
`endif

endmodule
