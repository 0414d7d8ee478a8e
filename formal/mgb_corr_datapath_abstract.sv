// Stand-in for mgb_corr_datapath in proofs that read only the visit flow
//
// The real ring reads and group join run unchanged. The wipe-off and the
// accumulators are replaced by a delay line of the same length, so each
// visit is done in the same cycle as in the real datapath, and the visit's
// result, its dump, measurement and error flags included, is a free value
// fixed when the visit is done, within the datapath's rule for dumps.
module mgb_corr_datapath
  import mgb_pkg::*;
#(
    parameter mgb_cfg_t Cfg = MgbDefaultCfg,
    parameter type ring_req_t = mgb_ring_req_t,
    parameter type ring_rsp_t = mgb_ring_rsp_t,
    parameter type cg_group_t = mgb_cg_group_t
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
    input  logic      cg_group_valid_i,
    output logic      cg_group_ready_o,
    input  cg_group_t cg_group_i,

    // Visit outcome
    output mgb_corr_result_t [VisitSlots-1:0] result_o,
    output logic             [VisitSlots-1:0] done_o
);

  // Join to done: stage 1, stage 2, the four wipe stages, then the result
  localparam int unsigned Stages = 6;

  typedef logic [VisitSlotWidth-1:0] slot_index_t;

  // Ring reads and the join of code groups
  logic join_fire;
  logic join_end;
  slot_index_t join_slot;
  logic [GroupWidth-1:0] join_group;
  mgb_sample_t [Lanes-1:0] join_samples;

  mgb_corr_join #(
      .Cfg       (Cfg),
      .ring_req_t(ring_req_t),
      .ring_rsp_t(ring_rsp_t)
  ) u_join (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slot_i           (slot_i),
      .slot_valid_i     (slot_valid_i),
      .slot_free_valid_i(slot_free_valid_i),
      .slot_free_index_i(slot_free_index_i),
      .ring_req_valid_o (ring_req_valid_o),
      .ring_req_ready_i (ring_req_ready_i),
      .ring_req_o       (ring_req_o),
      .ring_rsp_valid_i (ring_rsp_valid_i),
      .ring_rsp_i       (ring_rsp_i),
      .release_valid_o  (release_valid_o),
      .release_slot_o   (release_slot_o),
      .cg_group_valid_i (cg_group_valid_i),
      .cg_group_ready_o (cg_group_ready_o),
      .cg_group_last_i  (cg_group_i.last),
      .join_fire_o      (join_fire),
      .join_end_o       (join_end),
      .join_slot_o      (join_slot),
      .join_group_o     (join_group),
      .join_samples_o   (join_samples)
  );

  logic unused;
  assign unused = ^{join_fire, join_group, join_samples, cg_group_i};

  // Visit ends in flight
  logic [Stages-1:0] end_q;
  slot_index_t [Stages-1:0] end_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_q <= '0;
      end_slot_q <= '0;
    end else begin
      end_q[0] <= join_end;
      end_slot_q[0] <= join_slot;
      for (int s = 1; s < Stages; s++) begin
        end_q[s] <= end_q[s-1];
        end_slot_q[s] <= end_slot_q[s-1];
      end
    end
  end

  // Result, free and fixed when the visit is done
  mgb_corr_result_t free_result;
  mgb_corr_result_t [VisitSlots-1:0] result_q;
  logic [VisitSlots-1:0] done_q;

  mgb_formal_free #(
      .Width($bits(mgb_corr_result_t))
  ) u_free_result (
      .value_o(free_result)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else begin
      if (end_q[Stages-1]) begin
        done_q[end_slot_q[Stages-1]] <= 1'b1;
      end
      if (slot_free_valid_i) begin
        done_q[slot_free_index_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (end_q[Stages-1]) begin
      result_q[end_slot_q[Stages-1]] <= free_result;
    end
  end

  // The datapath dumps only in a visit that streams and starts accumulating
  // (specification, "Integration and dumps"), which the real module asserts.
  // Without this rule a commit's visit could end with a second dump.
  always_comb begin
    if (end_q[Stages-1] && free_result.dump) begin
      assume (slot_i[end_slot_q[Stages-1]].stream && slot_i[end_slot_q[Stages-1]].accumulating);
    end
  end

  assign result_o = result_q;
  assign done_o   = done_q;

endmodule
