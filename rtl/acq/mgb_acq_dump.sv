// Snapshot dump of the acquisition engine
//
// A dump copies the valid snapshot to the snapshot ring as 128 records of 16 words each. We
// read the snapshot RAM one word a cycle into a pack register, move every full record to an
// output register and offer it on the record arbiter's lowest-priority port. At most eight
// records are unanswered by the record writer at a time, and when all 128 are answered the
// counts of written and failed records go out as the detail of the snapshot-dumped event.
module mgb_acq_dump
  import mgb_pkg::*;
  import mgb_acq_pkg::*;
#(
    parameter type rec_item_t = mgb_pkg::mgb_rec_item_t,
    parameter type answer_t   = mgb_pkg::mgb_rec_answer_t
) (
    input logic clk_i,
    input logic rst_ni,

    input  logic start_i,
    output logic dumping_o,

    output logic                         ram_req_o,
    output logic [SnapshotAddrWidth-1:0] ram_addr_o,
    input  logic [SnapshotWordWidth-1:0] ram_rdata_i,

    output logic      rec_valid_o,
    input  logic      rec_ready_i,
    output rec_item_t rec_o,

    input answer_t answer_i,

    output logic        event_valid_o,
    input  logic        event_ready_i,
    output logic [63:0] event_detail_o
);

  localparam int unsigned RecordWords = RecordWidth / SnapshotWordWidth;
  localparam int unsigned WordSlotWidth = $clog2(RecordWords);
  localparam int unsigned PackCountWidth = $clog2(RecordWords + 1);
  localparam int unsigned WordCountWidth = $clog2(SnapshotWords + 1);
  localparam int unsigned RecordCountWidth = $clog2(DumpRecords + 1);
  localparam int unsigned CreditWidth = $clog2(DumpCredit + 1);
  localparam int unsigned AnswerWidth = 3;

  typedef logic [PackCountWidth-1:0] pack_count_t;
  typedef logic [RecordCountWidth-1:0] record_count_t;
  typedef logic [CreditWidth-1:0] credit_t;

  logic dumping_q;
  logic [WordCountWidth-1:0] read_count_q;
  logic read_q;
  pack_count_t pack_count_q;
  logic [RecordWords-1:0][SnapshotWordWidth-1:0] pack_q;
  logic out_valid_q;
  mgb_record_t out_record_q;
  record_count_t granted_q;
  credit_t unanswered_q;
  record_count_t written_q;
  record_count_t failed_q;

  logic read;
  logic pack_full;
  logic transfer;
  logic grant;
  logic finish;
  logic [AnswerWidth-1:0] answered;

  // Reads
  // The read decision uses registers only, so the RAM address and request stay off the
  // arbiter's grant path. A full pack register therefore waits one cycle for its move.
  assign pack_full = (pack_count_q == pack_count_t'(RecordWords));
  assign read = dumping_q && (read_count_q != WordCountWidth'(SnapshotWords)) &&
      ((32'(pack_count_q) + 32'(read_q)) < RecordWords);

  assign ram_req_o = read;
  assign ram_addr_o = read_count_q[SnapshotAddrWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_count_q <= '0;
      read_q <= 1'b0;
    end else begin
      read_q <= read;
      if (start_i) begin
        read_count_q <= '0;
      end else if (read) begin
        read_count_q <= read_count_q + 1'b1;
      end
    end
  end

  // Packing
  assign transfer = pack_full && !out_valid_q;

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      pack_q[pack_count_q[WordSlotWidth-1:0]] <= ram_rdata_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pack_count_q <= '0;
    end else if (start_i || transfer) begin
      pack_count_q <= '0;
    end else if (read_q) begin
      pack_count_q <= pack_count_q + 1'b1;
    end
  end

  // Output register
  assign grant = rec_valid_o && rec_ready_i;
  assign rec_valid_o = out_valid_q && (unanswered_q != credit_t'(DumpCredit));

  always_ff @(posedge clk_i) begin
    if (transfer) begin
      out_record_q <= mgb_record_t'(pack_q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (transfer) begin
      out_valid_q <= 1'b1;
    end else if (grant) begin
      out_valid_q <= 1'b0;
    end
  end

  always_comb begin
    rec_o = '0;
    rec_o.ring = RingSnapshot;
    rec_o.record = out_record_q;
  end

  // Credit and outcome
  assign answered = AnswerWidth'(answer_i.written) + AnswerWidth'(answer_i.failed);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      granted_q <= '0;
      unanswered_q <= '0;
      written_q <= '0;
      failed_q <= '0;
    end else begin
      unanswered_q <= unanswered_q + credit_t'(grant) - credit_t'(answered);
      if (start_i) begin
        granted_q <= '0;
        written_q <= '0;
        failed_q  <= '0;
      end else begin
        granted_q <= granted_q + record_count_t'(grant);
        written_q <= written_q + record_count_t'(answer_i.written);
        failed_q  <= failed_q + record_count_t'(answer_i.failed);
      end
    end
  end

  // End of the dump
  // The end waits while an earlier dump's event is still held, which keeps DUMPING up.
  assign finish = dumping_q && (granted_q == record_count_t'(DumpRecords)) &&
      (unanswered_q == '0) && (!event_valid_o || event_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dumping_q <= 1'b0;
    end else if (start_i) begin
      dumping_q <= 1'b1;
    end else if (finish) begin
      dumping_q <= 1'b0;
    end
  end

  assign dumping_o = dumping_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_valid_o  <= 1'b0;
      event_detail_o <= '0;
    end else if (finish) begin
      event_valid_o  <= 1'b1;
      event_detail_o <= {48'd0, 8'(failed_q), 8'(written_q)};
    end else if (event_ready_i) begin
      event_valid_o <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // Record port: valid held until ready, payload stable
  assert property (rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(rec_o))
  else $error("snapshot record changed before ready");
  assert property (event_valid_o && !event_ready_i |=> event_valid_o && $stable(event_detail_o));

  // Credit and record bounds
  assert property (unanswered_q <= credit_t'(DumpCredit))
  else $error("%0d snapshot records unanswered", unanswered_q);
  assert property (granted_q <= record_count_t'(DumpRecords))
  else $error("more than %0d records in one dump", DumpRecords);
  assert property (32'(answered) <= 32'(unanswered_q))
  else $error("answer for a snapshot record that was never granted");
  assert property (32'(written_q) + 32'(failed_q) + 32'(unanswered_q) == 32'(granted_q));

  // Reads and packing
  assert property (start_i |-> !dumping_q && !out_valid_q && !read_q && unanswered_q == '0);
  assert property (32'(pack_count_q) + 32'(read_q) <= RecordWords);
  assert property (transfer |-> !read_q);
  assert property (grant |-> dumping_q);
  assert property (!dumping_q |-> !ram_req_o && !out_valid_q);
  assert property (finish |-> read_count_q == WordCountWidth'(SnapshotWords) && !out_valid_q &&
                   pack_count_q == '0 && !read_q);
`endif

endmodule
