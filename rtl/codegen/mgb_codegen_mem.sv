// Code memory with its tracking word buffers, acquisition port and host port
//
// Each visit slot keeps two 256-bit words of its memory code (the word under
// the chip position and the word after it in code order) and the first
// eight chips of the code period, and refetches as the position moves on.
// Tracking reads have priority, the active slot first, then acquisition,
// then the host, whose writes are read-modify-writes of one word.
module mgb_codegen_mem #(
    parameter mgb_pkg::mgb_cfg_t Cfg = mgb_pkg::MgbDefaultCfg,
    parameter type cm_host_req_t = mgb_pkg::mgb_cm_host_req_t,
    parameter type cm_host_rsp_t = mgb_pkg::mgb_cm_host_rsp_t,
    parameter type cm_acq_req_t = mgb_pkg::mgb_cm_acq_req_t,
    parameter type cm_acq_rsp_t = mgb_pkg::mgb_cm_acq_rsp_t,
    parameter int unsigned Slots = 2,
    localparam int unsigned AddrWidth = mgb_pkg::CodeMemAddrWidth,
    localparam int unsigned IndexWidth = mgb_pkg::CodeIndexWidth,
    localparam int unsigned WordWidth = mgb_pkg::CodeMemWordWidth,
    localparam int unsigned RelWidth = IndexWidth - 8
) (
    input  logic                                          clk_i,
    input  logic                                          rst_ni,
    input  logic         [     Slots-1:0]                 clear_i,
    input  logic         [     Slots-1:0]                 fetch_i,
    input  logic         [     Slots-1:0][ AddrWidth-1:0] base_i,
    input  logic         [     Slots-1:0][  RelWidth-1:0] last_word_i,
    input  logic         [     Slots-1:0][IndexWidth-1:0] position_i,
    input  logic                                          active_slot_i,
    input  logic         [IndexWidth-1:0]                 distance_i,
    output logic         [           7:0]                 chips_o,
    output logic                                          chips_ready_o,
    input  logic                                          cm_host_req_valid_i,
    output logic                                          cm_host_req_ready_o,
    input  cm_host_req_t                                  cm_host_req_i,
    output logic                                          cm_host_rsp_valid_o,
    output cm_host_rsp_t                                  cm_host_rsp_o,
    input  logic                                          cm_acq_req_valid_i,
    output logic                                          cm_acq_req_ready_o,
    input  cm_acq_req_t                                   cm_acq_req_i,
    output logic                                          cm_acq_rsp_valid_o,
    output cm_acq_rsp_t                                   cm_acq_rsp_o
);

  localparam int unsigned Entries = 2;
  localparam int unsigned LaneCount = WordWidth / 32;

  typedef enum logic [1:0] {
    HostIdle,
    HostRead,
    HostCapture,
    HostWrite
  } host_state_e;

  typedef enum logic [1:0] {
    DestEntry0,
    DestEntry1,
    DestHead
  } dest_e;

  // Slot buffers
  logic [Slots-1:0][Entries-1:0][WordWidth-1:0] word_q;
  logic [Slots-1:0][Entries-1:0][AddrWidth-1:0] tag_q;
  logic [Slots-1:0][Entries-1:0] tagged_q;
  logic [Slots-1:0][Entries-1:0] loaded_q;
  logic [Slots-1:0][7:0] head_q;
  logic [Slots-1:0] head_tagged_q;
  logic [Slots-1:0] head_loaded_q;

  // Wanted words per slot
  logic [Slots-1:0][AddrWidth-1:0] want_current;
  logic [Slots-1:0][AddrWidth-1:0] want_next;
  logic [Slots-1:0] fetch_req;
  logic [Slots-1:0][AddrWidth-1:0] fetch_addr;
  dest_e [Slots-1:0] fetch_dest;

  always_comb begin
    for (int s = 0; s < Slots; s++) begin
      logic [ RelWidth-1:0] rel;
      logic [AddrWidth-1:0] rel_next;
      logic [  Entries-1:0] has_current;
      logic [  Entries-1:0] has_next;
      rel = position_i[s][IndexWidth-1:8];
      rel_next = (rel == last_word_i[s]) ? '0 : rel[AddrWidth-1:0] + 1'b1;
      want_current[s] = base_i[s] + AddrWidth'(rel);
      want_next[s] = base_i[s] + rel_next;
      for (int e = 0; e < Entries; e++) begin
        has_current[e] = tagged_q[s][e] && (tag_q[s][e] == want_current[s]);
        has_next[e] = tagged_q[s][e] && (tag_q[s][e] == want_next[s]);
      end
      fetch_req[s]  = 1'b0;
      fetch_addr[s] = want_current[s];
      fetch_dest[s] = DestEntry0;
      if (fetch_i[s]) begin
        if (has_current == '0) begin
          fetch_req[s]  = 1'b1;
          fetch_dest[s] = has_next[0] ? DestEntry1 : DestEntry0;
        end else if (has_next == '0) begin
          fetch_req[s]  = 1'b1;
          fetch_addr[s] = want_next[s];
          fetch_dest[s] = has_current[0] ? DestEntry1 : DestEntry0;
        end else if (!head_tagged_q[s]) begin
          fetch_req[s]  = 1'b1;
          fetch_addr[s] = base_i[s];
          fetch_dest[s] = DestHead;
        end
      end
    end
  end

  // Port arbitration
  logic track_grant;
  logic track_slot;
  logic acq_grant;
  logic host_grant;
  logic ram_req;
  logic ram_we;
  logic [AddrWidth-1:0] ram_addr;
  logic [WordWidth-1:0] ram_wdata;
  logic [WordWidth-1:0] ram_rdata;
  host_state_e host_state_q;
  cm_host_req_t host_req_q;
  logic [WordWidth-1:0] host_word_q;
  logic dest_valid_q;
  logic dest_slot_q;
  dest_e dest_q;

  always_comb begin
    track_slot = active_slot_i;
    if (!fetch_req[active_slot_i]) begin
      track_slot = !active_slot_i;
    end
  end

  assign track_grant = fetch_req[track_slot];
  assign cm_acq_req_ready_o = !track_grant;
  assign acq_grant = cm_acq_req_valid_i && !track_grant;
  assign host_grant = !track_grant && !cm_acq_req_valid_i &&
      ((host_state_q == HostRead) || (host_state_q == HostWrite));

  always_comb begin
    ram_req = track_grant || acq_grant || host_grant;
    ram_we = 1'b0;
    ram_addr = fetch_addr[track_slot];
    ram_wdata = host_word_q;
    if (!track_grant) begin
      if (acq_grant) begin
        ram_addr = cm_acq_req_i.addr;
      end else begin
        ram_addr = host_req_q.addr[mgb_pkg::CodeMemHostAddrWidth-1-:AddrWidth];
        ram_we   = (host_state_q == HostWrite);
      end
    end
  end

  mgb_ram_sp #(
      .Words(Cfg.CodeMemWords),
      .Width(WordWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Read routing
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dest_valid_q <= 1'b0;
      dest_slot_q <= 1'b0;
      dest_q <= DestEntry0;
      cm_acq_rsp_valid_o <= 1'b0;
    end else begin
      dest_valid_q <= track_grant;
      cm_acq_rsp_valid_o <= acq_grant;
      if (track_grant) begin
        dest_slot_q <= track_slot;
        dest_q <= fetch_dest[track_slot];
      end
    end
  end

  assign cm_acq_rsp_o.rdata = ram_rdata;

  // Slot buffer state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tagged_q <= '0;
      loaded_q <= '0;
      head_tagged_q <= '0;
      head_loaded_q <= '0;
      tag_q <= '0;
    end else begin
      if (dest_valid_q) begin
        if (dest_q == DestHead) begin
          head_loaded_q[dest_slot_q] <= 1'b1;
        end else begin
          loaded_q[dest_slot_q][dest_q==DestEntry1] <= 1'b1;
        end
      end
      if (track_grant) begin
        if (fetch_dest[track_slot] == DestHead) begin
          head_tagged_q[track_slot] <= 1'b1;
          head_loaded_q[track_slot] <= 1'b0;
        end else begin
          tagged_q[track_slot][fetch_dest[track_slot]==DestEntry1] <= 1'b1;
          loaded_q[track_slot][fetch_dest[track_slot]==DestEntry1] <= 1'b0;
          tag_q[track_slot][fetch_dest[track_slot]==DestEntry1] <= fetch_addr[track_slot];
        end
      end
      for (int s = 0; s < Slots; s++) begin
        if (clear_i[s]) begin
          tagged_q[s] <= '0;
          loaded_q[s] <= '0;
          head_tagged_q[s] <= 1'b0;
          head_loaded_q[s] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (dest_valid_q) begin
      if (dest_q == DestHead) begin
        head_q[dest_slot_q] <= ram_rdata[7:0];
      end else begin
        word_q[dest_slot_q][dest_q==DestEntry1] <= ram_rdata;
      end
    end
  end

  // Chips for the active slot
  // Chips before the period end come from the current word and its
  // successor at the chip offset; chips after it come from the head.
  logic [AddrWidth-1:0] chunk_word;
  logic [AddrWidth-1:0] chunk_word_next;
  logic [Entries-1:0] current_hit;
  logic [Entries-1:0] next_hit;
  logic [WordWidth-1:0] current_word;
  logic [WordWidth-1:0] next_word;
  logic [7:0] offset;
  logic [3:0] before_end;
  logic crosses;
  logic wraps;

  assign offset = position_i[active_slot_i][7:0];
  assign chunk_word = want_current[active_slot_i];
  assign chunk_word_next = chunk_word + 1'b1;
  assign wraps = distance_i < IndexWidth'(8);
  assign before_end = wraps ? distance_i[3:0] : 4'd8;
  assign crosses = ({1'b0, offset} + 9'(before_end) - 9'd1) > 9'd255;

  always_comb begin
    current_word = '0;
    next_word = '0;
    for (int e = 0; e < Entries; e++) begin
      current_hit[e] = loaded_q[active_slot_i][e] && (tag_q[active_slot_i][e] == chunk_word);
      next_hit[e] = loaded_q[active_slot_i][e] && (tag_q[active_slot_i][e] == chunk_word_next);
      if (current_hit[e]) begin
        current_word = current_word | word_q[active_slot_i][e];
      end
      if (next_hit[e]) begin
        next_word = next_word | word_q[active_slot_i][e];
      end
    end
  end

  assign chips_ready_o = (current_hit != '0) && (!crosses || (next_hit != '0)) &&
      (!wraps || head_loaded_q[active_slot_i]);

  always_comb begin
    logic [WordWidth+6:0] joined;
    logic [7:0] span;
    joined = {next_word[6:0], current_word};
    span   = joined[9'(offset)+:8];
    for (int j = 0; j < 8; j++) begin
      if (4'(j) < before_end) begin
        chips_o[j] = span[j];
      end else begin
        chips_o[j] = head_q[active_slot_i][3'(j)-before_end[2:0]];
      end
    end
  end

  // Host read-modify-write
  logic [$clog2(LaneCount)-1:0] host_lane;
  logic [WordWidth-1:0] host_merged;

  assign host_lane = host_req_q.addr[$clog2(LaneCount)-1:0];
  assign cm_host_req_ready_o = (host_state_q == HostIdle);

  always_comb begin
    host_merged = ram_rdata;
    for (int b = 0; b < 4; b++) begin
      if (host_req_q.wstrb[b]) begin
        host_merged[32*host_lane+8*b+:8] = host_req_q.wdata[8*b+:8];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      host_state_q <= HostIdle;
      host_req_q <= '0;
      cm_host_rsp_valid_o <= 1'b0;
      cm_host_rsp_o <= '0;
    end else begin
      cm_host_rsp_valid_o <= 1'b0;
      unique case (host_state_q)
        HostIdle: begin
          if (cm_host_req_valid_i) begin
            host_req_q   <= cm_host_req_i;
            host_state_q <= HostRead;
          end
        end
        HostRead: begin
          if (host_grant) begin
            host_state_q <= HostCapture;
          end
        end
        HostCapture: begin
          if (host_req_q.we) begin
            host_state_q <= HostWrite;
          end else begin
            cm_host_rsp_valid_o <= 1'b1;
            cm_host_rsp_o.rdata <= ram_rdata[32*host_lane+:32];
            host_state_q <= HostIdle;
          end
        end
        default: begin
          if (host_grant) begin
            cm_host_rsp_valid_o <= 1'b1;
            cm_host_rsp_o.rdata <= '0;
            host_state_q <= HostIdle;
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (host_state_q == HostCapture) begin
      host_word_q <= host_merged;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cm_host_req_valid_i && !cm_host_req_ready_o |=> cm_host_req_valid_i && $stable(
      cm_host_req_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cm_acq_req_valid_i && !cm_acq_req_ready_o |=> cm_acq_req_valid_i && $stable(
      cm_acq_req_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {track_grant, acq_grant, host_grant}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dest_valid_q && (dest_q != DestHead) |-> tagged_q[dest_slot_q][dest_q == DestEntry1]);
`endif

endmodule
