// Single-port RAM wrapper

module bw_ram_1p #(
    parameter  int unsigned DEPTH = 64,
    parameter  int unsigned WIDTH = 32,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic en,
    input logic we,
    input logic [AddrW-1:0] addr,
    input logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseFlops = (DEPTH * WIDTH) <= FlopMaxBits;

  // Macro shapes
  localparam bit UseMacro2048x39 = !UseFlops && (DEPTH % 2048 == 0);
  localparam bit UseMacro256x32 = !UseFlops && !UseMacro2048x39 && (DEPTH % 256 == 0);
  localparam int unsigned MacroDepth = UseMacro2048x39 ? 2048 : 256;
  localparam int unsigned MacroWidth = UseMacro2048x39 ? 39 : 32;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);

  // Macro tiling
  localparam int unsigned Columns = (WIDTH + MacroWidth - 1) / MacroWidth;
  localparam int unsigned Rows = (DEPTH + MacroDepth - 1) / MacroDepth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned RowSlots = (Rows > 1) ? 2 ** RowW : 1;
  localparam int unsigned TiledW = Columns * MacroWidth;

  // Read flag copies, one for each group of output bits
  localparam int unsigned SelectGroupW = 8;
  localparam int unsigned SelectCopies = (WIDTH + SelectGroupW - 1) / SelectGroupW;

  if (UseFlops) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];
    logic unused_rst_n;

    // Leave the reset unused because the flop array registers rdata itself
    assign unused_rst_n = rst_n;

    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (en && !we) begin
        rdata <= mem[addr];
      end
    end

  end else if (UseMacro2048x39 || UseMacro256x32) begin : g_macros
    logic [TiledW-1:0] tile_wdata;
    logic [RowSlots-1:0][TiledW-1:0] tile_rdata;
    logic [Rows-1:0] tile_ce;
    logic [MacroAddrW-1:0] tile_addr;
    logic [RowW-1:0] row_sel;
    (* keep *) logic [SelectCopies-1:0] read_q;
    logic [WIDTH-1:0] hold_q;
    logic [WIDTH-1:0] read_data;

    // Split the address
    if (Rows > 1) begin : g_row_sel
      assign row_sel = RowW'(addr >> MacroAddrW);
    end else begin : g_row_one
      assign row_sel = '0;
    end
    assign tile_addr  = addr[MacroAddrW-1:0];
    assign tile_wdata = TiledW'(wdata);

    // Pad the read mux to a power of two so an address past DEPTH reads zero
    for (genvar row = Rows; row < RowSlots; row++) begin : g_row_pad
      assign tile_rdata[row] = '0;
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      assign tile_ce[row] = en && (row_sel == RowW'(row));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        if (UseMacro2048x39) begin : g_2048x39
          fakeram7_2048x39 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce[row]),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata[column*MacroWidth+:MacroWidth]),
              .rd_out (tile_rdata[row][column*MacroWidth+:MacroWidth])
          );
        end else begin : g_256x32
          fakeram7_256x32 u_macro (
              .clk    (clk),
              .ce_in  (tile_ce[row]),
              .we_in  (we),
              .addr_in(tile_addr),
              .wd_in  (tile_wdata[column*MacroWidth+:MacroWidth]),
              .rd_out (tile_rdata[row][column*MacroWidth+:MacroWidth])
          );
        end
      end
    end

    // Keep one read flag per eight output bits, so no copy drives more than its group's mux and
    // hold enable. The copies carry keep, because synthesis otherwise merges equal registers.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        read_q <= '0;
      end else begin
        read_q <= {SelectCopies{en && !we}};
      end
    end

    // Select the row read. A single row needs no select, and a select flop that only ever
    // loads zero would still drive a mux on every read bit.
    if (Rows > 1) begin : g_row_read
      logic [RowW-1:0] row_sel_q;

      always_ff @(posedge clk) begin
        if (en && !we) begin
          row_sel_q <= row_sel;
        end
      end

      assign read_data = tile_rdata[row_sel_q][WIDTH-1:0];
    end else begin : g_one_row_read
      assign read_data = tile_rdata[0][WIDTH-1:0];
    end

    // Hold the last read word, because the macros leave rd_out undefined after a write or an
    // idle cycle
    always_ff @(posedge clk) begin
      for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
        if (read_q[bit_index/SelectGroupW]) begin
          hold_q[bit_index] <= read_data[bit_index];
        end
      end
    end

    always_comb begin
      for (int bit_index = 0; bit_index < WIDTH; bit_index++) begin
        rdata[bit_index] = read_q[bit_index/SelectGroupW] ? read_data[bit_index] : hold_q[bit_index];
      end
    end

  end else begin : g_unsupported
    $error("bw_ram_1p: no macro tiling for DEPTH %0d", DEPTH);
  end

endmodule
