// RAM wrapper exerciser

module bw_ram_1p_exerciser #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned OPERATIONS = 4000,
    parameter string LABEL = "ram"
) (
    input logic clk,
    input logic rst_n,
    output logic done,
    output int unsigned errors,
    output int unsigned checks
);

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  logic en;
  logic we;
  logic [AddrW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic reset_pulse;
  logic ram_rst_n;

  logic [WIDTH-1:0] model[int unsigned];

  assign ram_rst_n = rst_n && !reset_pulse;

  bw_ram_1p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk  (clk),
      .rst_n(ram_rst_n),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    word = '0;
    for (int chunk = 0; chunk < WIDTH; chunk += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  // Pick addresses near macro and row boundaries more often than the rest
  function automatic int unsigned random_address();
    int unsigned boundaries[$];
    boundaries = '{0, 1, 255, 256, 511, 512, 767, 2047, 2048, DEPTH - 1, DEPTH - 2};
    case ($urandom_range(
        3
    ))
      0: begin
        int unsigned pick;
        pick = boundaries[$urandom_range(boundaries.size()-1)];
        return (pick < DEPTH) ? pick : DEPTH - 1;
      end
      1: return $urandom_range(15);
      default: return $urandom_range(DEPTH - 1);
    endcase
  endfunction

  task automatic check_read(input int unsigned address, input logic [WIDTH-1:0] observed);
    if (!model.exists(address)) begin
      return;
    end
    checks++;
    if (observed !== model[address]) begin
      errors++;
      $error("%s: read of %0d gave %h, expected %h", LABEL, address, observed, model[address]);
    end
  endtask

  initial begin
    logic [WIDTH-1:0] held;

    done = 1'b0;
    errors = 0;
    checks = 0;
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    held = 'x;
    reset_pulse = 1'b0;

    repeat (2) @(negedge clk);
    wait (rst_n);

    // Write and read back all ones, then all zeros, at the corners
    for (int pass = 0; pass < 2; pass++) begin
      int unsigned corners[$];
      corners = '{0, DEPTH - 1, DEPTH / 2, DEPTH / 3};
      foreach (corners[index]) begin
        en = 1'b1;
        we = 1'b1;
        addr = AddrW'(corners[index]);
        wdata = (pass == 0) ? '1 : '0;
        model[corners[index]] = wdata;
        @(negedge clk);
        we = 1'b0;
        @(negedge clk);
        check_read(corners[index], rdata);
      end
    end
    en = 1'b0;

    // Random reads, writes and idle cycles
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      int unsigned kind;
      int unsigned address;

      kind = $urandom_range(9);
      address = random_address();
      en = kind < 8;
      we = kind < 4;
      addr = AddrW'(address);
      wdata = random_word();
      if (kind < 4) begin
        model[address] = wdata;
      end
      @(negedge clk);

      // Check the read, or that rdata held its last value
      if (kind >= 4 && kind < 8) begin
        check_read(address, rdata);
      end else if (held !== 'x) begin
        checks++;
        if (rdata !== held) begin
          errors++;
          $error("%s: rdata changed to %h without a read, held %h", LABEL, rdata, held);
        end
      end
      held = rdata;

      // Reset halfway through, after an idle cycle, and check that rdata and the words survive it
      if (operation == OPERATIONS / 2) begin
        en = 1'b0;
        we = 1'b0;
        @(negedge clk);
        reset_pulse = 1'b1;
        repeat (2) @(negedge clk);
        reset_pulse = 1'b0;
        @(negedge clk);
        if (held !== 'x) begin
          checks++;
          if (rdata !== held) begin
            errors++;
            $error("%s: rdata changed to %h across a reset, held %h", LABEL, rdata, held);
          end
        end
        $display("%s: reset after %0d operations", LABEL, operation + 1);
      end
    end

    en = 1'b0;
    we = 1'b0;
    $display("%s: %0d checks, %0d errors", LABEL, checks, errors);
    done = 1'b1;
  end

endmodule
