// Correlator ring reads and group join
//
// We read the ring words of each streaming visit of a ready block in group
// order, at most four ahead, and pair every code generator group with its word.
// A visit that does not stream passes as one token, and the ring slot is
// released after the last group of a block.
module mgb_corr_join
  import mgb_pkg::*;
#(
    parameter mgb_cfg_t Cfg = MgbDefaultCfg,
    parameter type ring_req_t = mgb_ring_req_t,
    parameter type ring_rsp_t = mgb_ring_rsp_t
) (
    input logic clk_i,
    input logic rst_ni,

    // Visit slots
    input mgb_corr_visit_t [    VisitSlots-1:0] slot_i,
    input logic            [    VisitSlots-1:0] slot_valid_i,
    input logic                                 slot_free_valid_i,
    input logic            [VisitSlotWidth-1:0] slot_free_index_i,

    // Sample ring
    output logic                      ring_req_valid_o,
    input  logic                      ring_req_ready_i,
    output ring_req_t                 ring_req_o,
    input  logic                      ring_rsp_valid_i,
    input  ring_rsp_t                 ring_rsp_i,
    output logic                      release_valid_o,
    output logic      [SlotWidth-1:0] release_slot_o,

    // Code generator groups
    input  logic cg_group_valid_i,
    output logic cg_group_ready_o,
    input  logic cg_group_last_i,

    // Joined group
    output logic                             join_fire_o,
    output logic                             join_end_o,
    output logic        [VisitSlotWidth-1:0] join_slot_o,
    output logic        [    GroupWidth-1:0] join_group_o,
    output mgb_sample_t [         Lanes-1:0] join_samples_o
);

  localparam int unsigned RingDepth = 4;
  localparam int unsigned OutstandingWidth = 3;
  // A block's group count is a power of two, so the last group doubles as
  // the wrap mask of the group counters
  localparam logic [GroupWidth-1:0] LastGroup = GroupWidth'(Cfg.BlockWords - 1);

  typedef logic [VisitSlotWidth-1:0] slot_index_t;

  // Ring requests
  slot_index_t request_slot_q;
  logic [GroupWidth-1:0] request_group_q;
  logic [VisitSlots-1:0] requested_q;
  logic [OutstandingWidth-1:0] outstanding_q;
  logic request_active;
  logic request_reads;
  logic request_fire;
  logic ring_pop;
  logic ring_out_valid;
  ring_rsp_t ring_out;
  logic ring_in_ready;
  logic [$clog2(RingDepth + 1)-1:0] ring_level;

  assign request_active = slot_valid_i[request_slot_q] && !requested_q[request_slot_q];
  assign request_reads = slot_i[request_slot_q].stream && slot_i[request_slot_q].block_ready;
  assign ring_req_valid_o = request_active && request_reads &&
      (outstanding_q < OutstandingWidth'(RingDepth));
  assign ring_req_o.addr = {slot_i[request_slot_q].ring_slot, request_group_q};
  assign request_fire = ring_req_valid_o && ring_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_slot_q <= '0;
      request_group_q <= '0;
      requested_q <= '0;
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OutstandingWidth'(request_fire) -
          OutstandingWidth'(ring_pop);
      if (slot_free_valid_i) begin
        requested_q[slot_free_index_i] <= 1'b0;
      end
      if (request_fire) begin
        request_group_q <= (request_group_q + 1'b1) & LastGroup;
      end
      if ((request_fire && request_group_q == LastGroup) || (request_active && !request_reads)) begin
        requested_q[request_slot_q] <= 1'b1;
        request_slot_q <= request_slot_q + 1'b1;
      end
    end
  end

  mgb_fifo #(
      .data_t(ring_rsp_t),
      .Depth (RingDepth)
  ) u_ring_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (1'b0),
      .in_valid_i (ring_rsp_valid_i),
      .in_ready_o (ring_in_ready),
      .in_data_i  (ring_rsp_i),
      .out_valid_o(ring_out_valid),
      .out_ready_i(ring_pop),
      .out_data_o (ring_out),
      .level_o    (ring_level)
  );

  // Join of code groups and ring words
  slot_index_t join_slot_q;
  logic [GroupWidth-1:0] join_group_q;
  logic [VisitSlots-1:0] joined_q;
  logic join_active;
  logic join_needs_ring;
  logic join_fire;
  logic join_end;
  logic release_valid_q;
  logic [SlotWidth-1:0] release_slot_q;

  assign join_active = slot_valid_i[join_slot_q] && !joined_q[join_slot_q];
  assign join_needs_ring = slot_i[join_slot_q].block_ready;
  assign cg_group_ready_o = join_active && slot_i[join_slot_q].stream &&
      (!join_needs_ring || ring_out_valid);
  assign join_fire = join_active && (!slot_i[join_slot_q].stream || (cg_group_valid_i && cg_group_ready_o));
  assign ring_pop = join_fire && slot_i[join_slot_q].stream && join_needs_ring;
  assign join_end = join_fire && (!slot_i[join_slot_q].stream || join_group_q == LastGroup);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      join_slot_q <= '0;
      join_group_q <= '0;
      joined_q <= '0;
      release_valid_q <= 1'b0;
      release_slot_q <= '0;
    end else begin
      release_valid_q <= join_end && slot_i[join_slot_q].block_last && slot_i[join_slot_q].block_ready;
      release_slot_q <= slot_i[join_slot_q].ring_slot;
      if (slot_free_valid_i) begin
        joined_q[slot_free_index_i] <= 1'b0;
      end
      if (join_fire && slot_i[join_slot_q].stream) begin
        join_group_q <= (join_group_q + 1'b1) & LastGroup;
      end
      if (join_end) begin
        joined_q[join_slot_q] <= 1'b1;
        join_slot_q <= join_slot_q + 1'b1;
      end
    end
  end

  assign release_valid_o = release_valid_q;
  assign release_slot_o = release_slot_q;

  assign join_fire_o = join_fire;
  assign join_end_o = join_end;
  assign join_slot_o = join_slot_q;
  assign join_group_o = join_group_q;
  assign join_samples_o = join_needs_ring ? ring_out.samples : '0;

`ifndef SYNTHESIS
  // Ring handshake holds until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ring_req_valid_o && !ring_req_ready_i |=>
                   ring_req_valid_o && $stable(
      ring_req_o
  ));

  // Ring reads only for a live slot of a ready block
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ring_req_valid_o |-> slot_valid_i[request_slot_q] && slot_i[request_slot_q].block_ready);

  // The response FIFO holds only requested words
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   OutstandingWidth'(ring_level) <= outstanding_q);

  // The response FIFO never overflows
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_rsp_valid_i |-> ring_in_ready);

  // Groups arrive in visit order, the last one flagged
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   join_fire && slot_i[join_slot_q].stream |->
                   cg_group_last_i == (join_group_q == LastGroup));
`endif

endmodule
