// Record arbiter: several record producers onto the record writer's one input
//
// Each record is one item, so it always passes whole. Ports are served round robin, starting
// after the port granted last, so a port that holds its valid waits for at most one record of
// each other round-robin port. With LowPriorityLast set, the last port stays out of the round
// robin and is granted only in a cycle in which no other port holds a valid record. The granted
// record goes into an output register.
module mgb_record_arb #(
    parameter int unsigned NumPorts = 2,
    parameter bit LowPriorityLast = 1'b0,
    parameter type item_t = mgb_pkg::mgb_rec_item_t
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic  [NumPorts-1:0] in_valid_i,
    output logic  [NumPorts-1:0] in_ready_o,
    input  item_t [NumPorts-1:0] in_item_i,
    output logic                 out_valid_o,
    input  logic                 out_ready_i,
    output item_t                out_item_o
);

  localparam int unsigned PortWidth = (NumPorts > 1) ? $clog2(NumPorts) : 1;
  localparam int unsigned RoundRobinPorts = LowPriorityLast ? NumPorts - 1 : NumPorts;
  localparam int unsigned LowPort = NumPorts - 1;

  typedef logic [PortWidth-1:0] port_t;

  if (LowPriorityLast && NumPorts < 2) begin : gen_ports_error
    $error("mgb_record_arb needs a round-robin port besides the low-priority one");
  end

  // Hold every input off while in reset
  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // Round robin
  port_t last_q;
  port_t grant_port;
  logic  grant_valid;
  logic  grant_low;

  always_comb begin
    int unsigned candidate;
    grant_port  = last_q;
    grant_valid = 1'b0;
    grant_low   = 1'b0;
    for (int unsigned k = RoundRobinPorts; k >= 1; k--) begin
      candidate = 32'(last_q) + k;
      if (candidate >= RoundRobinPorts) begin
        candidate = candidate - RoundRobinPorts;
      end
      if (in_valid_i[port_t'(candidate)]) begin
        grant_port  = port_t'(candidate);
        grant_valid = 1'b1;
      end
    end
    if (LowPriorityLast && !grant_valid && in_valid_i[LowPort]) begin
      grant_port  = port_t'(LowPort);
      grant_valid = 1'b1;
      grant_low   = 1'b1;
    end
  end

  // Output register
  logic  out_valid_q;
  item_t out_item_q;
  logic  load;

  assign load = running_q && (!out_valid_q || out_ready_i);

  always_comb begin
    in_ready_o = '0;
    in_ready_o[grant_port] = load && grant_valid;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      last_q <= port_t'(RoundRobinPorts - 1);
    end else if (load) begin
      out_valid_q <= grant_valid;
      if (grant_valid && !grant_low) begin
        last_q <= grant_port;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load && grant_valid) begin
      out_item_q <= in_item_i[grant_port];
    end
  end

  assign out_valid_o = out_valid_q;
  assign out_item_o  = out_item_q;

`ifndef SYNTHESIS
  // Assertions
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic [NumPorts-1:0] in_take;
  logic out_take;

  assign in_take  = in_valid_i & in_ready_o;
  assign out_take = out_valid_o && out_ready_i;

  // Handshakes: valid held until ready, payload stable
  for (genvar p = 0; p < NumPorts; p++) begin : gen_port_check
    assert property (in_valid_i[p] && !in_ready_o[p] |=> in_valid_i[p])
    else $error("port %0d dropped its valid before ready", p);
    assert property (in_valid_i[p] && !in_ready_o[p] |=> $stable(in_item_i[p]))
    else $error("port %0d changed its record before ready", p);
  end
  assert property (out_valid_o && !out_ready_i |=> out_valid_o && $stable(out_item_o));
  assert property (!running_q |-> in_ready_o == '0);

  // Nothing lost or duplicated: one record taken at a time, and every record taken leaves
  // exactly once
  logic [7:0] taken_q;
  logic [7:0] sent_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
      sent_q  <= '0;
    end else begin
      taken_q <= taken_q + 8'(in_take != '0);
      sent_q  <= sent_q + 8'(out_take);
    end
  end

  assert property ($onehot0(in_take));
  assert property (8'(taken_q - sent_q) == 8'(out_valid_q))
  else $error("records taken and sent differ by more than the output register");

  // Fairness: a waiting round-robin port sees at most RoundRobinPorts - 1 records of other
  // ports go first, and the low-priority port never goes ahead of a valid record
  logic [NumPorts-1:0][7:0] passed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      passed_q <= '0;
    end else begin
      for (int p = 0; p < NumPorts; p++) begin
        if (!in_valid_i[p] || in_ready_o[p]) begin
          passed_q[p] <= '0;
        end else if (in_take != '0) begin
          passed_q[p] <= passed_q[p] + 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < RoundRobinPorts; p++) begin : gen_fair_check
    assert property (passed_q[p] < 8'(RoundRobinPorts))
    else $error("port %0d passed over %0d times", p, passed_q[p]);
  end

  if (LowPriorityLast) begin : gen_low_check
    assert property (in_ready_o[LowPort] |-> in_valid_i[RoundRobinPorts-1:0] == '0)
    else $error("low-priority port granted ahead of a valid record");
    assert property (last_q < port_t'(RoundRobinPorts));
  end
`endif

endmodule
