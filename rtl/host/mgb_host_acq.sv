// Acquisition register window of the host interface
//
// Passes host reads and writes in the acquisition window to the engine's
// register port, one at a time, and hands back the engine's data and
// response. A read waiting together with a write goes first, so a read and a
// write taken in the same cycle see the register value from before the write.
module mgb_host_acq #(
    parameter type reg_req_t = mgb_pkg::mgb_acq_reg_req_t,
    parameter type reg_rsp_t = mgb_pkg::mgb_acq_reg_rsp_t
) (
    input  logic                                    clk_i,
    // The assertions' disable iff reads rst_ni as a synchronous signal
    // verilator lint_off SYNCASYNCNET
    input  logic                                    rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                    read_want_i,
    input  logic     [mgb_pkg::AcqRegAddrWidth-1:0] read_addr_i,
    output logic                                    read_done_o,
    output logic     [                        31:0] read_data_o,
    output logic     [                         1:0] read_resp_o,
    input  logic                                    write_want_i,
    input  logic     [mgb_pkg::AcqRegAddrWidth-1:0] write_addr_i,
    input  logic     [                        31:0] write_data_i,
    output logic                                    write_done_o,
    output logic     [                         1:0] write_resp_o,
    output logic                                    reg_req_valid_o,
    input  logic                                    reg_req_ready_i,
    output reg_req_t                                reg_req_o,
    input  logic                                    reg_rsp_valid_i,
    input  reg_rsp_t                                reg_rsp_i
);

  typedef enum logic [1:0] {
    PortIdle,
    PortRequest,
    PortResponse
  } port_state_e;

  port_state_e state_q;
  logic        write_q;
  reg_req_t    req_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= PortIdle;
      write_q <= 1'b0;
      req_q   <= '0;
    end else begin
      unique case (state_q)
        PortIdle: begin
          if (read_want_i) begin
            state_q     <= PortRequest;
            write_q     <= 1'b0;
            req_q       <= '0;
            req_q.write <= 1'b0;
            req_q.addr  <= read_addr_i;
          end else if (write_want_i) begin
            state_q     <= PortRequest;
            write_q     <= 1'b1;
            req_q       <= '0;
            req_q.write <= 1'b1;
            req_q.addr  <= write_addr_i;
            req_q.wdata <= write_data_i;
          end
        end
        PortRequest: begin
          if (reg_req_ready_i) state_q <= PortResponse;
        end
        PortResponse: begin
          if (reg_rsp_valid_i) state_q <= PortIdle;
        end
        default: state_q <= PortIdle;
      endcase
    end
  end

  assign reg_req_valid_o = state_q == PortRequest;
  assign reg_req_o       = req_q;

  // Answers
  assign read_done_o     = state_q == PortResponse && reg_rsp_valid_i && !write_q;
  assign read_data_o     = reg_rsp_i.rdata;
  assign read_resp_o     = reg_rsp_i.resp;
  assign write_done_o    = state_q == PortResponse && reg_rsp_valid_i && write_q;
  assign write_resp_o    = reg_rsp_i.resp;

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Request held with a stable payload until taken
  assert property (reg_req_valid_o && !reg_req_ready_i |=> reg_req_valid_o && $stable(reg_req_o));

  // Responses only to the one access in flight
  assert property (reg_rsp_valid_i |-> state_q == PortResponse);
  assert property ($onehot0({read_done_o, write_done_o}));

  // The host holds each want until its access is done
  assert property (state_q != PortIdle && !write_q |-> read_want_i);
  assert property (state_q != PortIdle && write_q |-> write_want_i);

  assert property (!$isunknown({reg_req_valid_o, read_done_o, write_done_o}));
`endif

endmodule
