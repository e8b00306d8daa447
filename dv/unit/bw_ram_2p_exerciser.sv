// Two-port RAM wrapper exerciser

module bw_ram_2p_exerciser #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 16,
    parameter int unsigned OPERATIONS = 6000,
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

  logic write_en;
  logic [AddrW-1:0] write_addr;
  logic [WIDTH-1:0] write_data;
  logic read_en;
  logic [AddrW-1:0] read_addr;
  logic [WIDTH-1:0] read_data;
  logic reset_pulse;
  logic ram_rst_n;

  logic [WIDTH-1:0] model[int unsigned];

  assign ram_rst_n = rst_n && !reset_pulse;

  bw_ram_2p #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk       (clk),
      .rst_n     (ram_rst_n),
      .write_en  (write_en),
      .write_addr(write_addr),
      .write_data(write_data),
      .read_en   (read_en),
      .read_addr (read_addr),
      .read_data (read_data)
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
    boundaries = '{0, 1, 63, 64, 127, 128, 255, DEPTH - 1, DEPTH - 2};
    case ($urandom_range(
        3
    ))
      0: begin
        int unsigned pick;
        pick = boundaries[$urandom_range(boundaries.size()-1)];
        return (pick < DEPTH) ? pick : DEPTH - 1;
      end
      1: return $urandom_range(7);
      default: return $urandom_range(DEPTH - 1);
    endcase
  endfunction

  // Compare a read with the word the model held when the read was issued
  task automatic check_read(input int unsigned address, input bit known,
                            input logic [WIDTH-1:0] expected);
    if (!known) begin
      return;
    end
    checks++;
    if (read_data !== expected) begin
      errors++;
      $error("%s: read of %0d gave %h, expected %h", LABEL, address, read_data, expected);
    end
  endtask

  initial begin
    int unsigned read_address;
    bit read_known;
    logic [WIDTH-1:0] read_expected;

    done = 1'b0;
    errors = 0;
    checks = 0;
    write_en = 1'b0;
    write_addr = '0;
    write_data = '0;
    read_en = 1'b0;
    read_addr = '0;
    reset_pulse = 1'b0;

    repeat (2) @(negedge clk);
    wait (rst_n);

    // Write all ones, then all zeros, at the corners and read each back in the next cycle
    for (int pass = 0; pass < 2; pass++) begin
      int unsigned corners[$];
      corners = '{0, DEPTH - 1, DEPTH / 2, DEPTH / 3};
      foreach (corners[index]) begin
        write_en = 1'b1;
        write_addr = AddrW'(corners[index]);
        write_data = (pass == 0) ? '1 : '0;
        model[corners[index]] = write_data;
        @(negedge clk);
        write_en  = 1'b0;
        read_en   = 1'b1;
        read_addr = AddrW'(corners[index]);
        @(negedge clk);
        read_en = 1'b0;
        check_read(corners[index], 1'b1, model[corners[index]]);
      end
    end

    // Random writes and reads, on both ports in the same cycle where the addresses differ
    read_known = 1'b0;
    for (int operation = 0; operation < OPERATIONS; operation++) begin
      int unsigned kind;
      int unsigned write_address;
      int unsigned address;

      kind = $urandom_range(9);
      write_address = random_address();
      address = random_address();
      write_en = kind < 6;
      read_en = (kind >= 3 && kind < 9) && !(write_en && address == write_address);
      write_addr = AddrW'(write_address);
      write_data = random_word();
      read_addr = AddrW'(address);

      // Take the expected word before this cycle's write lands in the model
      read_address = address;
      read_known = read_en && model.exists(address);
      if (read_known) begin
        read_expected = model[address];
      end
      if (write_en) begin
        model[write_address] = write_data;
      end
      @(negedge clk);
      if (read_en) begin
        check_read(read_address, read_known, read_expected);
      end

      // Reset halfway through, after an idle cycle, and check that the words survive it
      if (operation == OPERATIONS / 2) begin
        write_en = 1'b0;
        read_en  = 1'b0;
        @(negedge clk);
        reset_pulse = 1'b1;
        repeat (2) @(negedge clk);
        reset_pulse = 1'b0;
        @(negedge clk);
        $display("%s: reset after %0d operations", LABEL, operation + 1);
      end
    end

    // Read back every word written
    write_en = 1'b0;
    foreach (model[address]) begin
      read_en = 1'b1;
      read_addr = AddrW'(address);
      read_expected = model[address];
      @(negedge clk);
      check_read(address, 1'b1, read_expected);
    end

    read_en = 1'b0;
    $display("%s: %0d checks, %0d errors", LABEL, checks, errors);
    done = 1'b1;
  end

endmodule
