// W channel of the record writer: queue words in, 64-bit beats out
//
// Words read from the record queue land in a small FIFO and leave as beats on the registered
// W channel. A credit counter holds back the beats of a burst until its AW handshake is done.
module mgb_record_beats #(
    parameter int unsigned QueueWordWidth = mgb_pkg::RecordWidth / 2,
    parameter int unsigned Depth = 2,
    parameter int unsigned MaxBursts = 16
) (
    input  logic                             clk_i,
    input  logic                             rst_ni,
    input  logic                             read_i,
    input  logic                             read_last_i,
    input  logic [       QueueWordWidth-1:0] rdata_i,
    output logic                             space_o,
    input  logic                             aw_done_i,
    output logic                             w_valid_o,
    output logic [mgb_pkg::MemDataWidth-1:0] w_data_o,
    output logic                             w_last_o,
    input  logic                             w_ready_i
);

  import mgb_pkg::*;

  localparam int unsigned BeatsPerWord = QueueWordWidth / MemDataWidth;
  localparam int unsigned BeatWidth = $clog2(BeatsPerWord);
  localparam int unsigned IndexWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned CreditWidth = $clog2(MaxBursts + 1);

  typedef logic [IndexWidth-1:0] index_t;

  // Read in flight
  logic read_q;
  logic read_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q <= 1'b0;
      read_last_q <= 1'b0;
    end else begin
      read_q <= read_i;
      read_last_q <= read_last_i;
    end
  end

  // Word FIFO
  logic [Depth-1:0][QueueWordWidth-1:0] words_q;
  logic [Depth-1:0] last_q;
  index_t write_q;
  index_t read_index_q;
  logic [CountWidth-1:0] count_q;
  logic pop;

  function automatic index_t next_slot(input index_t x);
    return (x == index_t'(Depth - 1)) ? '0 : x + 1'b1;
  endfunction

  always_ff @(posedge clk_i) begin
    if (read_q) begin
      words_q[write_q] <= rdata_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_q <= '0;
      write_q <= '0;
      read_index_q <= '0;
      count_q <= '0;
    end else begin
      if (read_q) begin
        last_q[write_q] <= read_last_q;
        write_q <= next_slot(write_q);
      end
      if (pop) begin
        read_index_q <= next_slot(read_index_q);
      end
      count_q <= count_q + CountWidth'(read_q) - CountWidth'(pop);
    end
  end

  assign space_o = (count_q + CountWidth'(read_q)) < CountWidth'(Depth);

  // Beats
  logic [BeatWidth-1:0] beat_q;
  logic [CreditWidth-1:0] credit_q;
  logic load;
  logic load_last;

  assign load = (count_q != '0) && (credit_q != '0) && (~w_valid_o | w_ready_i);
  assign load_last = last_q[read_index_q] && (beat_q == BeatWidth'(BeatsPerWord - 1));
  assign pop = load && (beat_q == BeatWidth'(BeatsPerWord - 1));

  always_ff @(posedge clk_i) begin
    if (load) begin
      w_data_o <= words_q[read_index_q][beat_q*MemDataWidth+:MemDataWidth];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_o <= 1'b0;
      w_last_o <= 1'b0;
      beat_q <= '0;
      credit_q <= '0;
    end else begin
      if (load) begin
        w_valid_o <= 1'b1;
        w_last_o <= load_last;
        beat_q <= beat_q + 1'b1;
      end else if (w_ready_i) begin
        w_valid_o <= 1'b0;
      end
      credit_q <= credit_q + CreditWidth'(aw_done_i) - CreditWidth'(load & load_last);
    end
  end

`ifndef SYNTHESIS
  // Assertions
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  assert property (read_q |-> count_q < CountWidth'(Depth) || pop);
  assert property (read_i |-> space_o);
  assert property (credit_q <= CreditWidth'(MaxBursts));
`endif

endmodule
