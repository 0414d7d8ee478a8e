// Ingest word stream seen by the acquisition capture

package tb_top_probe_pkg;
  timeunit 1ns;
  timeprecision 1ps;

  bit watch;
  longint unsigned first_word;
  longint unsigned last_word;
  longint unsigned word_index[$];
  realtime word_time[$];
  longint unsigned word_cycle[$];

  function automatic void watch_words(longint unsigned first, longint unsigned last);
    word_index.delete();
    word_time.delete();
    word_cycle.delete();
    first_word = first;
    last_word = last;
    watch = 1'b1;
  endfunction

  // Time a word left the ingest unit, or a negative time if it never did
  function automatic realtime time_of(longint unsigned index);
    foreach (word_index[k]) if (word_index[k] == index) return word_time[k];
    return -1.0;
  endfunction
endpackage

module tb_top_word_probe
  import mgb_pkg::*;
#(
    parameter type word_t = mgb_word_t
) (
    input logic  clk_i,
    input logic  rst_ni,
    input logic  word_valid_o,
    input word_t word_o
);
  timeunit 1ns;
  timeprecision 1ps;

  // Core clock edges, which a stopped clock does not advance
  longint unsigned cycle;

  always @(posedge clk_i) begin
    cycle++;
    if (rst_ni && word_valid_o && tb_top_probe_pkg::watch) begin
      longint unsigned index;
      index = longint'(word_o.index);
      if (index >= tb_top_probe_pkg::first_word && index <= tb_top_probe_pkg::last_word) begin
        tb_top_probe_pkg::word_index.push_back(index);
        tb_top_probe_pkg::word_time.push_back($realtime);
        tb_top_probe_pkg::word_cycle.push_back(cycle);
      end
    end
  end
endmodule

bind mgb_ingest tb_top_word_probe #(.word_t(word_t)) u_word_probe (.*);
