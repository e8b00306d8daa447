// APB4 master and check counter

package config_apb_pkg;

  class config_apb_master;
    virtual config_apb_if bus;
    bit abort;
    int unsigned timeout;
    int errors;
    int checks;

    function new(virtual config_apb_if bus);
      this.bus = bus;
      abort = 1'b0;
      timeout = 4000;
      errors = 0;
      checks = 0;
      bus.psel = 1'b0;
      bus.penable = 1'b0;
      bus.paddr = '0;
      bus.pwrite = 1'b0;
      bus.pwdata = '0;
      bus.pstrb = '0;
      bus.pprot = '0;
    endfunction

    function void check(bit condition, string message);
      checks++;
      if (!condition) begin
        errors++;
        $error("%s", message);
      end
    endfunction

    // One access with a setup cycle, waiting for PREADY or an abort
    task transfer(input bit write, input int unsigned addr, input logic [31:0] wdata,
                  input logic [3:0] strb, output logic [31:0] rdata, output bit slverr,
                  output bit aborted);
      int unsigned waited = 0;
      aborted = 1'b0;
      @(posedge bus.pclk);
      bus.paddr <= addr[11:0];
      bus.pwrite <= write;
      bus.pwdata <= write ? wdata : $urandom();
      bus.pstrb <= write ? strb : 4'b0000;
      bus.pprot <= 3'($urandom());
      bus.psel <= 1'b1;
      bus.penable <= 1'b0;
      @(posedge bus.pclk);
      bus.penable <= 1'b1;
      forever begin
        @(posedge bus.pclk);
        if (abort) begin
          aborted = 1'b1;
          break;
        end
        if (bus.pready) begin
          break;
        end
        waited++;
        if (waited > timeout) begin
          $fatal(1, "APB access to 0x%03h never completed", addr);
        end
      end
      rdata  = bus.prdata;
      slverr = bus.pslverr;
      bus.psel <= 1'b0;
      bus.penable <= 1'b0;
    endtask

    task write(input int unsigned addr, input logic [31:0] data, input logic [3:0] strb = 4'hF);
      logic [31:0] rdata;
      bit slverr;
      bit aborted;
      transfer(1'b1, addr, data, strb, rdata, slverr, aborted);
      check(!slverr, $sformatf("write to 0x%03h answered PSLVERR", addr));
    endtask

    task read(input int unsigned addr, output logic [31:0] data);
      bit slverr;
      bit aborted;
      transfer(1'b0, addr, '0, '0, data, slverr, aborted);
      check(!slverr, $sformatf("read of 0x%03h answered PSLVERR", addr));
    endtask

    task expect_read(input int unsigned addr, input logic [31:0] expected, input string what);
      logic [31:0] data;
      read(addr, data);
      check(data === expected, $sformatf(
            "%s: read 0x%08h from 0x%03h, expected 0x%08h", what, data, addr, expected));
    endtask
  endclass

endpackage
