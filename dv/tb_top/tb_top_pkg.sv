// Register access of the host software layer

package tb_top_pkg;
  timeunit 1ns;
  timeprecision 1ps;
  import mgb_axil_bfm_pkg::*;

  class tb_regs;
    mgb_axil_bfm host;
    string test_name;
    int unsigned errors;

    function new(mgb_axil_bfm host);
      this.host = host;
    endfunction

    task write(bit [15:0] addr, bit [31:0] data, mgb_axil_resp_e expected, bit [3:0] strobes);
      mgb_axil_resp_e resp;
      host.write({16'h0, addr}, data, strobes, resp);
      if (resp != expected) begin
        errors++;
        $display("%t ERROR [%s] write 0x%04h = 0x%08h answered %s, expected %s", $time, test_name, addr, data,
                 resp.name(), expected.name());
      end
    endtask

    task read(bit [15:0] addr, output bit [31:0] data, input mgb_axil_resp_e expected);
      mgb_axil_resp_e resp;
      host.read({16'h0, addr}, data, resp);
      if (resp != expected) begin
        errors++;
        $display("%t ERROR [%s] read 0x%04h answered %s, expected %s", $time, test_name, addr, resp.name(),
                 expected.name());
      end
    endtask
  endclass

endpackage
