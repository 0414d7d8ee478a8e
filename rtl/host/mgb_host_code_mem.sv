// Host port of the code memory, one access at a time
module mgb_host_code_mem #(
    parameter type cm_req_t = mgb_pkg::mgb_cm_host_req_t,
    parameter type cm_rsp_t = mgb_pkg::mgb_cm_host_rsp_t
) (
    input  logic                                        clk_i,
    // The assertions' disable iff reads rst_ni as a synchronous signal
    // verilator lint_off SYNCASYNCNET
    input  logic                                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                        read_want_i,
    input  logic    [mgb_pkg::CodeMemHostAddrWidth-1:0] read_addr_i,
    output logic                                        read_done_o,
    output logic    [                             31:0] read_data_o,
    input  logic                                        write_want_i,
    input  logic    [mgb_pkg::CodeMemHostAddrWidth-1:0] write_addr_i,
    input  logic    [                             31:0] write_data_i,
    input  logic    [                              3:0] write_strb_i,
    output logic                                        write_done_o,
    output logic                                        cm_req_valid_o,
    input  logic                                        cm_req_ready_i,
    output cm_req_t                                     cm_req_o,
    input  logic                                        cm_rsp_valid_i,
    input  cm_rsp_t                                     cm_rsp_i
);

  logic busy_q;
  logic owner_read_q;
  logic req_valid_q;
  cm_req_t req_q;

  // The owner stays waiting until its response, and a new request goes out
  // only once the port is free, so each want is sent exactly once.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      owner_read_q <= 1'b0;
      req_valid_q  <= 1'b0;
      req_q        <= '0;
    end else if (!busy_q && (read_want_i || write_want_i)) begin
      // Reads go first, so a read taken with a write sees the old word
      busy_q       <= 1'b1;
      owner_read_q <= read_want_i;
      req_valid_q  <= 1'b1;
      req_q.we     <= !read_want_i;
      req_q.addr   <= read_want_i ? read_addr_i : write_addr_i;
      req_q.wdata  <= read_want_i ? '0 : write_data_i;
      req_q.wstrb  <= read_want_i ? '0 : write_strb_i;
    end else begin
      if (req_valid_q && cm_req_ready_i) req_valid_q <= 1'b0;
      if (cm_rsp_valid_i) busy_q <= 1'b0;
    end
  end

  assign cm_req_valid_o = req_valid_q;
  assign cm_req_o       = req_q;
  assign read_done_o    = cm_rsp_valid_i && busy_q && owner_read_q;
  assign write_done_o   = cm_rsp_valid_i && busy_q && !owner_read_q;
  assign read_data_o    = cm_rsp_i.rdata;

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Assertions
  assert property (cm_req_valid_o && !cm_req_ready_i |=> cm_req_valid_o);
  assert property (cm_req_valid_o && !cm_req_ready_i |=> $stable(cm_req_o));
  assert property (cm_rsp_valid_i |-> busy_q);
  assert property (busy_q && owner_read_q |-> read_want_i);
  assert property (busy_q && !owner_read_q |-> write_want_i);
  assert property (req_valid_q |-> busy_q);
  assert property (!$isunknown({cm_req_valid_o, read_done_o, write_done_o}));
`endif

endmodule
