// Record writer: takes records from the record arbiter, queues them and writes them to rings
//
// A record taken on the valid/ready input is accepted or dropped in the next cycle, gets its
// ring's sequence number and slot, and waits in a small flop buffer until it is written as two
// words into the queue RAM. Ready falls only while that buffer is full. Each queued record
// leaves as one AW and eight W beats, and its ring's WRITE_INDEX moves on its B response.
// Records of a ring that is disabled or halted before they are sent are marked cancelled in
// place, so the AW side skips them and their responses change nothing. Snapshot records carry
// no header, so they pass unchanged, and the writer reports back how each of them ended.
module mgb_record #(
    parameter mgb_pkg::mgb_cfg_t Cfg = mgb_pkg::MgbDefaultCfg,
    parameter type axi_req_t = mgb_pkg::mgb_axi_req_t,
    parameter type axi_rsp_t = mgb_pkg::mgb_axi_rsp_t,
    parameter type answer_t = mgb_pkg::mgb_rec_answer_t
) (
    input  logic                                              clk_i,
    input  logic                                              rst_ni,
    input  logic                                              rec_valid_i,
    output logic                                              rec_ready_o,
    input  mgb_pkg::mgb_rec_item_t                            rec_i,
    input  mgb_pkg::mgb_ring_cfg_t    [mgb_pkg::NumRings-1:0] ring_cfg_i,
    output mgb_pkg::mgb_ring_status_t [mgb_pkg::NumRings-1:0] ring_status_o,
    input  logic                      [mgb_pkg::NumRings-1:0] ring_drops_clear_i,
    output logic                      [mgb_pkg::NumRings-1:0] ring_advance_o,
    output logic                      [mgb_pkg::NumRings-1:0] ring_halt_o,
    output logic                                              record_drop_o,
    output logic                                              queue_drop_o,
    output answer_t                                           snapshot_answer_o,
    output logic                                              idle_o,
    input  logic                                              stop_i,
    output axi_req_t                                          axi_req_o,
    input  axi_rsp_t                                          axi_rsp_i
);

  import mgb_pkg::*;

  // The producers stop on STOP and the queue drains by itself, so the writer needs nothing
  // from it
  logic unused_stop;
  assign unused_stop = stop_i;

  // Sizes
  localparam int unsigned QueueDepth = Cfg.RecordQueueDepth;
  localparam int unsigned QueueIndexWidth = $clog2(QueueDepth);
  localparam int unsigned QueuePointerWidth = QueueIndexWidth + 1;
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);
  localparam int unsigned QueueWordWidth = RecordWidth / 2;
  localparam int unsigned QueueWords = 2 * QueueDepth;
  localparam int unsigned QueueAddrWidth = QueueIndexWidth + 1;

  localparam int unsigned MaxBursts = Cfg.MaxBursts;
  localparam int unsigned BurstIndexWidth = $clog2(MaxBursts);
  localparam int unsigned BurstPointerWidth = BurstIndexWidth + 1;

  // The W side reads at most two queue words in any four cycles, which leaves the buffer two
  // write cycles, so the head record reaches the queue within four cycles and ready is never
  // low for longer.
  localparam int unsigned BufferDepth = 4;
  localparam int unsigned ReadyLowMax = 4;
  localparam int unsigned BufferIndexWidth = $clog2(BufferDepth);
  localparam int unsigned BufferPointerWidth = BufferIndexWidth + 1;

  localparam int unsigned LineAddrWidth = MemAddrWidth - 6;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [3:0] CacheBufferable = 4'b0011;

  typedef logic [QueuePointerWidth-1:0] queue_pointer_t;
  typedef logic [QueueIndexWidth-1:0] queue_index_t;
  typedef logic [BufferPointerWidth-1:0] buffer_pointer_t;
  typedef logic [BufferIndexWidth-1:0] buffer_index_t;
  typedef logic [BurstPointerWidth-1:0] burst_pointer_t;
  typedef logic [BurstIndexWidth-1:0] burst_index_t;

  // Ring state
  logic [NumRings-1:0] ring_arrive;
  logic [NumRings-1:0] ring_accept;
  logic [NumRings-1:0] ring_active;
  logic [NumRings-1:0] ring_full;
  logic [NumRings-1:0][31:0] ring_sequence;
  logic [NumRings-1:0] ring_issue;
  logic [NumRings-1:0] ring_discard;
  logic [NumRings-1:0][LineAddrWidth-1:0] ring_issue_addr;
  logic [NumRings-1:0] ring_complete;
  logic [NumRings-1:0] ring_error;
  logic [NumRings-1:0] ring_lost;

  // Active flag by ring code, so an out-of-range code reads inactive
  logic [3:0] active_by_code;
  assign active_by_code = 4'(ring_active);

  for (genvar r = 0; r < NumRings; r++) begin : gen_ring
    mgb_record_ring i_ring (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .cfg_i        (ring_cfg_i[r]),
        .drops_clear_i(ring_drops_clear_i[r]),
        .arrive_i     (ring_arrive[r]),
        .accept_i     (ring_accept[r]),
        .active_o     (ring_active[r]),
        .full_o       (ring_full[r]),
        .sequence_o   (ring_sequence[r]),
        .issue_i      (ring_issue[r]),
        .discard_i    (ring_discard[r]),
        .issue_addr_o (ring_issue_addr[r]),
        .complete_i   (ring_complete[r]),
        .error_i      (ring_error[r]),
        .lost_i       (ring_lost[r]),
        .status_o     (ring_status_o[r]),
        .advance_o    (ring_advance_o[r]),
        .halt_o       (ring_halt_o[r])
    );
  end

  // Input register
  logic in_valid_q;
  mgb_rec_item_t in_item_q;
  logic rec_take;

  assign rec_take = rec_valid_i && rec_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_valid_q <= 1'b0;
    end else begin
      in_valid_q <= rec_take;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rec_take) begin
      in_item_q <= rec_i;
    end
  end

  // Acceptance
  logic queue_full;
  logic ring_ready;
  logic [31:0] in_sequence;
  logic accept;
  logic arrive_drop;
  logic arrive_queue_drop;
  mgb_record_t in_record;

  always_comb begin
    ring_ready  = 1'b0;
    in_sequence = '0;
    for (int r = 0; r < NumRings; r++) begin
      ring_arrive[r] = in_valid_q && (in_item_q.ring == mgb_ring_e'(r));
      if (in_item_q.ring == mgb_ring_e'(r)) begin
        ring_ready  = ring_active[r] & ~ring_full[r];
        in_sequence = ring_sequence[r];
      end
    end
  end

  assign accept = in_valid_q & ring_ready & ~queue_full;
  assign arrive_drop = in_valid_q & ~accept;
  assign arrive_queue_drop = in_valid_q & ring_ready & queue_full;
  assign ring_accept = accept ? ring_arrive : '0;

  always_comb begin
    in_record = in_item_q.record;
    if (in_item_q.ring != RingSnapshot) begin
      in_record.header.sequence_number = in_sequence;
    end
  end

  // Input buffer
  mgb_record_t [BufferDepth-1:0] buffer_record_q;
  mgb_ring_e [BufferDepth-1:0] buffer_ring_q;
  logic [BufferDepth-1:0] buffer_cancel_q;
  buffer_pointer_t buffer_write_q;
  buffer_pointer_t buffer_read_q;
  buffer_index_t buffer_write_index;
  buffer_index_t buffer_read_index;
  logic buffer_empty;
  logic buffer_full;
  logic buffer_pop;

  buffer_pointer_t buffer_count;
  buffer_pointer_t buffer_count_next;
  logic ready_q;

  assign buffer_write_index = buffer_write_q[BufferIndexWidth-1:0];
  assign buffer_read_index = buffer_read_q[BufferIndexWidth-1:0];
  assign buffer_empty = (buffer_write_q == buffer_read_q);
  assign buffer_full = (buffer_write_index == buffer_read_index) && !buffer_empty;
  assign buffer_count = buffer_write_q - buffer_read_q;
  assign buffer_count_next = buffer_count + BufferPointerWidth'(accept) -
      BufferPointerWidth'(buffer_pop);

  // Ready for the next cycle, counting the record that enters the input register now. It is
  // low in reset, so nothing is taken while the writer is held.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= (32'(buffer_count_next) + 32'(rec_take)) < BufferDepth;
    end
  end

  assign rec_ready_o = ready_q;

  always_ff @(posedge clk_i) begin
    if (accept) begin
      buffer_record_q[buffer_write_index] <= in_record;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_ring_q   <= '{default: RingDump};
      buffer_cancel_q <= '0;
      buffer_write_q  <= '0;
      buffer_read_q   <= '0;
    end else begin
      for (int b = 0; b < BufferDepth; b++) begin
        if (!active_by_code[buffer_ring_q[b]]) begin
          buffer_cancel_q[b] <= 1'b1;
        end
      end
      if (accept) begin
        buffer_ring_q[buffer_write_index] <= in_item_q.ring;
        buffer_cancel_q[buffer_write_index] <= 1'b0;
        buffer_write_q <= buffer_write_q + 1'b1;
      end
      if (buffer_pop) begin
        buffer_read_q <= buffer_read_q + 1'b1;
      end
    end
  end

  // Queue pointers
  // Records sit in the queue RAM from queue_write_q back to walk_q. The AW side has passed the
  // ones before issue_q, and the W side has read the ones before walk_q.
  queue_pointer_t queue_write_q;
  logic queue_write_half_q;
  queue_pointer_t issue_q;
  queue_pointer_t walk_q;
  logic walk_half_q;
  logic [QueueCountWidth-1:0] queue_count_q;
  queue_index_t queue_write_index;
  queue_index_t issue_index;
  queue_index_t walk_index;

  assign queue_write_index = queue_write_q[QueueIndexWidth-1:0];
  assign issue_index = issue_q[QueueIndexWidth-1:0];
  assign walk_index = walk_q[QueueIndexWidth-1:0];

  // Queue tags
  // Pending records have not reached the AW side yet and are cancelled when their ring stops.
  // Past it the cancel flag is frozen, telling the W side which records were skipped.
  mgb_ring_e [QueueDepth-1:0] queue_ring_q;
  logic [QueueDepth-1:0] queue_cancel_q;
  logic [QueueDepth-1:0] queue_pending_q;

  // Port schedule
  // W-side reads come first. They take at most one cycle in four on average, which leaves the
  // buffer enough write cycles.
  logic read_request;
  logic read_space;
  logic write_request;
  logic write_grant;
  logic write_done;
  logic walk_valid;
  logic walk_skip;
  logic walk_release;
  logic ram_req;
  logic ram_we;
  logic [QueueAddrWidth-1:0] ram_addr;
  logic [QueueWordWidth-1:0] ram_wdata;
  logic [QueueWordWidth-1:0] ram_rdata;
  mgb_record_t buffer_head;
  logic buffer_head_cancel;

  assign walk_valid = (walk_q != issue_q);
  assign walk_skip = walk_valid & queue_cancel_q[walk_index];
  assign read_request = walk_valid & ~queue_cancel_q[walk_index] & read_space;
  assign walk_release = walk_skip | (read_request & walk_half_q);

  assign write_request = ~buffer_empty;
  assign write_grant = write_request & ~read_request;
  assign write_done = write_grant & queue_write_half_q;
  assign buffer_pop = write_done;

  assign buffer_head = buffer_record_q[buffer_read_index];
  assign buffer_head_cancel = buffer_cancel_q[buffer_read_index] |
                              ~active_by_code[buffer_ring_q[buffer_read_index]];

  assign ram_req = read_request | write_request;
  assign ram_we = write_grant;
  assign ram_addr = read_request ? {walk_index, walk_half_q} :
                                   {queue_write_index, queue_write_half_q};
  assign ram_wdata = queue_write_half_q ? buffer_head[RecordWidth-1:QueueWordWidth] :
                                          buffer_head[QueueWordWidth-1:0];

  mgb_ram_sp #(
      .Words(QueueWords),
      .Width(QueueWordWidth)
  ) i_queue_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // AW side
  logic head_valid;
  mgb_ring_e head_ring;
  logic head_cancel;
  logic head_discard;
  logic head_issue;
  logic aw_valid_q;
  logic bready_q;
  logic [LineAddrWidth-1:0] aw_line_q;
  logic aw_done;
  logic [BurstPointerWidth-1:0] burst_count;
  logic b_valid_q;

  assign head_valid = (issue_q != queue_write_q);
  assign head_ring = queue_ring_q[issue_index];
  assign head_cancel = queue_cancel_q[issue_index] | ~active_by_code[head_ring];
  assign head_discard = head_valid & head_cancel;
  assign head_issue = head_valid & ~head_cancel & ~aw_valid_q &
                      (burst_count < BurstPointerWidth'(MaxBursts));
  assign aw_done = aw_valid_q & axi_rsp_i.awready;

  for (genvar r = 0; r < NumRings; r++) begin : gen_head
    assign ring_issue[r]   = head_issue && (head_ring == mgb_ring_e'(r));
    assign ring_discard[r] = head_discard && (head_ring == mgb_ring_e'(r));
  end

  always_ff @(posedge clk_i) begin
    if (head_issue) begin
      aw_line_q <= ring_issue_addr[head_ring];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (head_issue) begin
      aw_valid_q <= 1'b1;
    end else if (axi_rsp_i.awready) begin
      aw_valid_q <= 1'b0;
    end
  end

  // Queue state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_ring_q <= '{default: RingDump};
      queue_cancel_q <= '0;
      queue_pending_q <= '0;
      queue_write_q <= '0;
      queue_write_half_q <= 1'b0;
      issue_q <= '0;
      walk_q <= '0;
      walk_half_q <= 1'b0;
      queue_count_q <= '0;
    end else begin
      for (int q = 0; q < QueueDepth; q++) begin
        if (queue_pending_q[q] && !active_by_code[queue_ring_q[q]]) begin
          queue_cancel_q[q] <= 1'b1;
        end
      end

      if (write_grant) begin
        queue_write_half_q <= ~queue_write_half_q;
      end
      if (write_done) begin
        queue_ring_q[queue_write_index] <= buffer_ring_q[buffer_read_index];
        queue_cancel_q[queue_write_index] <= buffer_head_cancel;
        queue_pending_q[queue_write_index] <= 1'b1;
        queue_write_q <= queue_write_q + 1'b1;
      end

      if (head_discard || head_issue) begin
        queue_pending_q[issue_index] <= 1'b0;
        issue_q <= issue_q + 1'b1;
      end
      if (head_discard) begin
        queue_cancel_q[issue_index] <= 1'b1;
      end

      if (read_request) begin
        walk_half_q <= ~walk_half_q;
      end
      if (walk_release) begin
        walk_q <= walk_q + 1'b1;
      end

      queue_count_q <= queue_count_q + QueueCountWidth'(accept) - QueueCountWidth'(walk_release);
    end
  end

  assign queue_full = (queue_count_q == QueueCountWidth'(QueueDepth));

  // W side
  logic w_valid;
  logic [MemDataWidth-1:0] w_data;
  logic w_last;

  mgb_record_beats #(
      .QueueWordWidth(QueueWordWidth),
      .Depth         (2),
      .MaxBursts     (MaxBursts)
  ) i_beats (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .read_i     (read_request),
      .read_last_i(walk_half_q),
      .rdata_i    (ram_rdata),
      .space_o    (read_space),
      .aw_done_i  (aw_done),
      .w_valid_o  (w_valid),
      .w_data_o   (w_data),
      .w_last_o   (w_last),
      .w_ready_i  (axi_rsp_i.wready)
  );

  // Outstanding bursts
  // One entry per issued AW, in issue order, popped by its B response. Entries of a ring that
  // stops are cancelled so their responses neither advance nor halt it.
  mgb_ring_e [MaxBursts-1:0] burst_ring_q;
  logic [MaxBursts-1:0] burst_cancel_q;
  burst_pointer_t burst_write_q;
  burst_pointer_t burst_read_q;
  burst_index_t burst_write_index;
  burst_index_t burst_read_index;
  logic b_error_q;
  mgb_ring_e b_ring;
  logic b_cancel;

  assign burst_write_index = burst_write_q[BurstIndexWidth-1:0];
  assign burst_read_index = burst_read_q[BurstIndexWidth-1:0];
  assign burst_count = burst_write_q - burst_read_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_ring_q   <= '{default: RingDump};
      burst_cancel_q <= '0;
      burst_write_q  <= '0;
      burst_read_q   <= '0;
    end else begin
      for (int b = 0; b < MaxBursts; b++) begin
        if (!active_by_code[burst_ring_q[b]]) begin
          burst_cancel_q[b] <= 1'b1;
        end
      end
      if (head_issue) begin
        burst_ring_q[burst_write_index] <= head_ring;
        burst_cancel_q[burst_write_index] <= 1'b0;
        burst_write_q <= burst_write_q + 1'b1;
      end
      if (b_valid_q) begin
        burst_read_q <= burst_read_q + 1'b1;
      end
    end
  end

  // Responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      b_error_q <= 1'b0;
    end else begin
      b_valid_q <= axi_rsp_i.bvalid;
      b_error_q <= axi_rsp_i.bresp[1];
    end
  end

  assign b_ring   = burst_ring_q[burst_read_index];
  assign b_cancel = burst_cancel_q[burst_read_index] | ~active_by_code[b_ring];

  for (genvar r = 0; r < NumRings; r++) begin : gen_response
    logic hit;
    assign hit = b_valid_q && (b_ring == mgb_ring_e'(r));
    assign ring_complete[r] = hit & ~b_cancel & ~b_error_q;
    assign ring_error[r] = hit & ~b_cancel & b_error_q;
    assign ring_lost[r] = hit & b_cancel;
  end

  // Events and idle
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_drop_o <= 1'b0;
      queue_drop_o <= 1'b0;
      idle_o <= 1'b0;
    end else begin
      record_drop_o <= arrive_drop | head_discard | (b_valid_q & b_cancel);
      queue_drop_o <= arrive_queue_drop;
      idle_o <= ~in_valid_q && (queue_count_q == '0) && (burst_count == '0);
    end
  end

  // Snapshot answers
  // A snapshot record ends in one of three places: dropped on arrival, discarded at the head
  // of the queue, or answered by its B response. Each place takes at most one record a cycle.
  logic snapshot_arrive_drop;
  logic snapshot_discard;
  logic snapshot_response;
  logic snapshot_written;

  assign snapshot_arrive_drop = arrive_drop && (in_item_q.ring == RingSnapshot);
  assign snapshot_discard = head_discard && (head_ring == RingSnapshot);
  assign snapshot_response = b_valid_q && (b_ring == RingSnapshot);
  assign snapshot_written = ring_complete[RingSnapshot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snapshot_answer_o <= '0;
    end else begin
      snapshot_answer_o.written <= snapshot_written;
      snapshot_answer_o.failed <= 2'(snapshot_arrive_drop) + 2'(snapshot_discard) +
          2'(snapshot_response && !snapshot_written);
    end
  end

  // AXI4 master
  always_comb begin
    axi_req_o = '0;
    axi_req_o.awid = '0;
    axi_req_o.awaddr = {aw_line_q, 6'b0};
    axi_req_o.awlen = 8'(RecordBeats - 1);
    axi_req_o.awsize = 3'($clog2(MemDataWidth / 8));
    axi_req_o.awburst = BurstIncr;
    axi_req_o.awcache = CacheBufferable;
    axi_req_o.awprot = '0;
    axi_req_o.awvalid = aw_valid_q;
    axi_req_o.wdata = w_data;
    axi_req_o.wstrb = '1;
    axi_req_o.wlast = w_last;
    axi_req_o.wvalid = w_valid;
    axi_req_o.bready = bready_q;
  end

  // Responses are taken from the first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bready_q <= 1'b0;
    end else begin
      bready_q <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Input handshake: valid held until ready, payload stable
  assert property (rec_valid_i && !rec_ready_o |=> rec_valid_i && $stable(rec_i))
  else $error("record input changed before ready");

  assert property (rec_valid_i |-> int'(rec_i.ring) < NumRings)
  else $error("record for an unknown ring");

  // Ready falls only with the buffer full, counting the input register, and for at most
  // ReadyLowMax cycles in a row
  logic [3:0] ready_low_q;
  logic ready_started_q;
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_started_q <= 1'b0;
    end else begin
      ready_started_q <= 1'b1;
    end
  end
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_low_q <= '0;
    end else if (rec_ready_o) begin
      ready_low_q <= '0;
    end else if (ready_low_q != '1) begin
      ready_low_q <= ready_low_q + 1'b1;
    end
  end
  assert property (ready_started_q && !rec_ready_o |->
                   32'(buffer_count) + 32'(in_valid_q) == BufferDepth)
  else $error("ready low with room in the input buffer");
  assert property (!rec_ready_o |-> 32'(ready_low_q) < ReadyLowMax)
  else $error("ready low for more than %0d cycles", ReadyLowMax);

  // Buffer and queue bounds
  assert property (accept |-> !buffer_full);
  assert property (queue_count_q <= QueueCountWidth'(QueueDepth));
  assert property (queue_pointer_t'(queue_write_q - walk_q) <= queue_pointer_t'(QueueDepth));
  assert property (queue_pointer_t'(issue_q - walk_q) <= queue_pointer_t'(queue_write_q - walk_q));
  assert property (burst_count <= BurstPointerWidth'(MaxBursts));

  // Handshake stability
  logic aw_stall;
  logic w_stall;
  assign aw_stall = axi_req_o.awvalid && !axi_rsp_i.awready;
  assign w_stall  = axi_req_o.wvalid && !axi_rsp_i.wready;
  assert property (aw_stall |=> axi_req_o.awvalid && $stable(axi_req_o.awaddr));
  assert property (w_stall |=> axi_req_o.wvalid && $stable({axi_req_o.wdata, axi_req_o.wlast}));

  // Burst shape
  assert property (axi_req_o.awvalid |-> axi_req_o.awaddr[5:0] == '0);

  // W beats follow their AW, eight to a burst
  logic [7:0] aw_handshakes_q;
  logic [7:0] w_bursts_q;
  logic [7:0] b_handshakes_q;
  logic [$clog2(RecordBeats)-1:0] w_beat_q;
  logic w_beat;

  assign w_beat = axi_req_o.wvalid & axi_rsp_i.wready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_handshakes_q <= '0;
      w_bursts_q <= '0;
      b_handshakes_q <= '0;
      w_beat_q <= '0;
    end else begin
      aw_handshakes_q <= aw_handshakes_q + 8'(aw_done);
      w_bursts_q <= w_bursts_q + 8'(w_beat & axi_req_o.wlast);
      b_handshakes_q <= b_handshakes_q + 8'(axi_rsp_i.bvalid);
      if (w_beat) begin
        w_beat_q <= w_beat_q + 1'b1;
      end
    end
  end

  assert property (axi_req_o.wvalid |-> aw_handshakes_q != w_bursts_q)
  else $error("W beat before its AW handshake");
  assert property (w_beat |-> axi_req_o.wlast == (w_beat_q == '1))
  else $error("WLAST not on the eighth beat");
  assert property (8'(aw_handshakes_q - b_handshakes_q) <= 8'(MaxBursts))
  else $error("more than %0d bursts outstanding", MaxBursts);

  // Responses come in order, one per finished burst, on ID 0
  assert property (axi_rsp_i.bvalid |-> w_bursts_q != b_handshakes_q)
  else $error("B response without a finished burst");
  assert property (axi_rsp_i.bvalid |-> axi_rsp_i.bid == '0);
  assert property (b_valid_q |-> burst_count != '0);

  // Snapshot records: every one taken is answered exactly once
  logic [15:0] snapshot_taken_q;
  logic [15:0] snapshot_answered_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snapshot_taken_q <= '0;
      snapshot_answered_q <= '0;
    end else begin
      snapshot_taken_q <= snapshot_taken_q + 16'(rec_take && (rec_i.ring == RingSnapshot));
      snapshot_answered_q <= snapshot_answered_q + 16'(snapshot_answer_o.written) +
          16'(snapshot_answer_o.failed);
    end
  end

  localparam int unsigned SnapshotHeldMax = QueueDepth + BufferDepth + MaxBursts + 2;

  assert property (16'(snapshot_taken_q - snapshot_answered_q) <= 16'(SnapshotHeldMax))
  else $error("snapshot records answered more often than taken");
  assert property (snapshot_written |-> snapshot_response);
`endif

endmodule
