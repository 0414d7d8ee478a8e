// State of one record ring: slot allocation, burst address, write index and counters
//
// Slots are allocated when a record is accepted and addressed when its burst is issued, so we
// keep two pointers besides WRITE_INDEX. While the ring is disabled both follow WRITE_INDEX,
// which makes an enable restart the ring there without a separate load step.
module mgb_record_ring (
    input  logic                                                  clk_i,
    input  logic                                                  rst_ni,
    input  mgb_pkg::mgb_ring_cfg_t                                cfg_i,
    input  logic                                                  drops_clear_i,
    input  logic                                                  arrive_i,
    input  logic                                                  accept_i,
    output logic                                                  active_o,
    output logic                                                  full_o,
    output logic                      [                     31:0] sequence_o,
    input  logic                                                  issue_i,
    input  logic                                                  discard_i,
    output logic                      [mgb_pkg::MemAddrWidth-7:0] issue_addr_o,
    input  logic                                                  complete_i,
    input  logic                                                  error_i,
    input  logic                                                  lost_i,
    output mgb_pkg::mgb_ring_status_t                             status_o,
    output logic                                                  advance_o,
    output logic                                                  halt_o
);

  import mgb_pkg::*;

  localparam int unsigned LineAddrWidth = MemAddrWidth - 6;
  localparam int unsigned CountWidth = 32;

  typedef logic [RingIndexWidth-1:0] index_t;
  typedef logic [LineAddrWidth-1:0] line_addr_t;

  logic enable_q;
  logic rising;
  logic halted_q;

  index_t write_index_q;
  index_t alloc_next_q;
  index_t issue_index_q;
  line_addr_t issue_addr_q;
  logic [CountWidth-1:0] sequence_q;
  logic [CountWidth-1:0] drops_q;

  // Index after x, wrapping at SIZE
  function automatic index_t next_index(input index_t x, input logic [RingIndexWidth:0] size);
    logic [RingIndexWidth:0] plus_one;
    plus_one = {1'b0, x} + 1'b1;
    return (plus_one == size) ? '0 : plus_one[RingIndexWidth-1:0];
  endfunction

  // Enable and halt
  assign rising   = cfg_i.enable & ~enable_q;
  assign active_o = cfg_i.enable & (~halted_q | rising);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q <= 1'b0;
      halted_q <= 1'b0;
    end else begin
      enable_q <= cfg_i.enable;
      if (rising) begin
        halted_q <= 1'b0;
      end else if (error_i) begin
        halted_q <= 1'b1;
      end
    end
  end

  // Write index
  // A WRITE_INDEX left outside a ring that software shrank would send bursts past its end, so
  // a disabled ring with WRITE_INDEX at or above SIZE restarts at slot 0.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_index_q <= '0;
    end else if (!cfg_i.enable) begin
      if ({1'b0, write_index_q} >= cfg_i.size) begin
        write_index_q <= '0;
      end
    end else if (complete_i) begin
      write_index_q <= next_index(write_index_q, cfg_i.size);
    end
  end

  // Allocation at acceptance
  assign full_o = (alloc_next_q == cfg_i.read_index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_next_q <= index_t'(1);
    end else if (!cfg_i.enable) begin
      alloc_next_q <= next_index(write_index_q, cfg_i.size);
    end else if (accept_i) begin
      alloc_next_q <= next_index(alloc_next_q, cfg_i.size);
    end
  end

  // Burst address at issue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_index_q <= '0;
      issue_addr_q  <= '0;
    end else if (!cfg_i.enable) begin
      issue_index_q <= write_index_q;
      issue_addr_q  <= cfg_i.base[MemAddrWidth-1:6] + line_addr_t'(write_index_q);
    end else if (issue_i) begin
      if (next_index(issue_index_q, cfg_i.size) == '0) begin
        issue_index_q <= '0;
        issue_addr_q  <= cfg_i.base[MemAddrWidth-1:6];
      end else begin
        issue_index_q <= issue_index_q + 1'b1;
        issue_addr_q  <= issue_addr_q + 1'b1;
      end
    end
  end

  assign issue_addr_o = issue_addr_q;

  // Sequence numbers
  // Every record offered to the ring takes a number, so drops leave gaps. An enable restarts
  // the count, and a record in the enabling cycle already gets number 0.
  assign sequence_o   = rising ? '0 : sequence_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sequence_q <= '0;
    end else if (arrive_i) begin
      sequence_q <= sequence_o + 1'b1;
    end else if (rising) begin
      sequence_q <= '0;
    end
  end

  // Drop counter
  // The increment is registered first to keep the acceptance decision off the 32-bit adder. A
  // clear discards the increment still in flight, which belongs to drops before the clear.
  logic [1:0] drop_increment;
  logic [1:0] drop_increment_q;
  logic [CountWidth:0] drop_sum;

  assign drop_increment = 2'(arrive_i && !accept_i) + 2'(discard_i) + 2'(lost_i);
  assign drop_sum = {1'b0, drops_q} + (CountWidth + 1)'(drop_increment_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_increment_q <= '0;
      drops_q <= '0;
    end else begin
      drop_increment_q <= drop_increment;
      if (drops_clear_i) begin
        drops_q <= '0;
      end else if (drop_sum[CountWidth]) begin
        drops_q <= '1;
      end else begin
        drops_q <= drop_sum[CountWidth-1:0];
      end
    end
  end

  // Status and events
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      advance_o <= 1'b0;
      halt_o <= 1'b0;
    end else begin
      advance_o <= complete_i;
      halt_o <= error_i;
    end
  end

  assign status_o = '{
          halted: halted_q,
          write_index: write_index_q,
          drops: drops_q,
          next_sequence: sequence_q
      };

`ifndef SYNTHESIS
  // Assertions
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Responses and issues only reach an active ring
  assert property ((complete_i | error_i | issue_i | accept_i) |-> active_o);
  assert property (accept_i |-> arrive_i & ~full_o);
  assert property ($onehot0({complete_i, error_i, lost_i}));
  assert property ($onehot0({issue_i, discard_i}));

  // Base and size change only while the ring is disabled, and settle for a cycle before an
  // enable so that the restart pointers are loaded from them
  logic [MemAddrWidth+RingIndexWidth:0] layout_q;
  logic layout_changed;
  logic layout_settled_q;

  assign layout_changed = ({cfg_i.base, cfg_i.size} != layout_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      layout_q <= '0;
      layout_settled_q <= 1'b0;
    end else begin
      layout_q <= {cfg_i.base, cfg_i.size};
      layout_settled_q <= !layout_changed;
    end
  end

  assert property (enable_q && cfg_i.enable |-> !layout_changed);
  assert property (rising |-> !layout_changed && layout_settled_q);

  // Bursts stay inside the ring
  assert property (active_o |-> {1'b0, issue_index_q} < cfg_i.size);
`endif

endmodule
