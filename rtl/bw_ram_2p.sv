// Two-port RAM wrapper

module bw_ram_2p #(
    parameter  int unsigned DEPTH = 128,
    parameter  int unsigned WIDTH = 68,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,

    // Write port
    input logic write_en,
    input logic [AddrW-1:0] write_addr,
    input logic [WIDTH-1:0] write_data,

    // Read port. The word is valid in the cycle after read_en only, because the macro leaves
    // its output undefined after a cycle without a read. A read of the address written in the
    // same cycle returns an undefined word.
    input logic read_en,
    input logic [AddrW-1:0] read_addr,
    output logic [WIDTH-1:0] read_data
);

  localparam int unsigned FlopMaxBits = 4096;
  localparam bit UseFlops = (DEPTH * WIDTH) <= FlopMaxBits;

  // Macro shape
  localparam int unsigned MacroDepth = 128;
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam bit UseMacros = !UseFlops && (DEPTH % MacroDepth == 0);

  // Macro tiling. Bits past the last whole column stay in flops when that array is itself
  // small enough for flops, and otherwise take one more column.
  localparam int unsigned WholeColumns = WIDTH / MacroWidth;
  localparam int unsigned RestW = WIDTH % MacroWidth;
  localparam bit RestInFlops = (RestW != 0) && (WholeColumns != 0) &&
      (DEPTH * RestW <= FlopMaxBits);
  localparam int unsigned MacroBits = RestInFlops ? WholeColumns * MacroWidth : WIDTH;
  localparam int unsigned Columns = (MacroBits + MacroWidth - 1) / MacroWidth;
  localparam int unsigned TiledW = Columns * MacroWidth;
  localparam int unsigned Rows = DEPTH / MacroDepth;
  localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned RowSlots = (Rows > 1) ? 2 ** RowW : 1;

  logic unused_rst_n;

  // Leave the reset unused, because no state here needs one
  assign unused_rst_n = rst_n;

  if (UseFlops) begin : g_flops
    logic [WIDTH-1:0] mem[DEPTH];

    always_ff @(posedge clk) begin
      if (write_en) begin
        mem[write_addr] <= write_data;
      end
    end

    always_ff @(posedge clk) begin
      if (read_en) begin
        read_data <= mem[read_addr];
      end
    end

  end else if (UseMacros) begin : g_macros
    logic [TiledW-1:0] tile_wdata;
    logic [RowSlots-1:0][TiledW-1:0] tile_rdata;
    logic [Rows-1:0] tile_wen;
    logic [Rows-1:0] tile_ren;
    logic [RowW-1:0] write_row;
    logic [RowW-1:0] read_row;
    logic [MacroBits-1:0] macro_read_data;

    // Split the addresses
    if (Rows > 1) begin : g_row_split
      assign write_row = RowW'(write_addr >> MacroAddrW);
      assign read_row  = RowW'(read_addr >> MacroAddrW);
    end else begin : g_row_one
      assign write_row = '0;
      assign read_row  = '0;
    end
    assign tile_wdata = TiledW'(write_data[MacroBits-1:0]);

    // Pad the read mux to a power of two so an address past DEPTH reads zero
    for (genvar row = Rows; row < RowSlots; row++) begin : g_row_pad
      assign tile_rdata[row] = '0;
    end

    for (genvar row = 0; row < Rows; row++) begin : g_row
      assign tile_wen[row] = write_en && (write_row == RowW'(row));
      assign tile_ren[row] = read_en && (read_row == RowW'(row));

      // Write every bit, as the mask is not needed
      for (genvar column = 0; column < Columns; column++) begin : g_column
        fakeregfile_128x64 u_macro (
            .wclk     (clk),
            .wen_in   (tile_wen[row]),
            .waddr_in (write_addr[MacroAddrW-1:0]),
            .wdata_in (tile_wdata[column*MacroWidth+:MacroWidth]),
            .wmask_in ('1),
            .rclk     (clk),
            .ren_in   (tile_ren[row]),
            .raddr_in (read_addr[MacroAddrW-1:0]),
            .rdata_out(tile_rdata[row][column*MacroWidth+:MacroWidth])
        );
      end
    end

    // Select the row read. A single row needs no select.
    if (Rows > 1) begin : g_row_read
      logic [RowW-1:0] read_row_q;

      always_ff @(posedge clk) begin
        if (read_en) begin
          read_row_q <= read_row;
        end
      end

      assign macro_read_data = tile_rdata[read_row_q][MacroBits-1:0];
    end else begin : g_one_row_read
      assign macro_read_data = tile_rdata[0][MacroBits-1:0];
    end

    // Keep the bits past the last whole macro column in flops beside the macros, so an entry a
    // few bits wider than a column does not take a second macro
    if (RestInFlops) begin : g_rest
      logic [RestW-1:0] rest_mem[DEPTH];
      logic [RestW-1:0] rest_read_q;

      always_ff @(posedge clk) begin
        if (write_en) begin
          rest_mem[write_addr] <= write_data[WIDTH-1:MacroBits];
        end
      end

      always_ff @(posedge clk) begin
        if (read_en) begin
          rest_read_q <= rest_mem[read_addr];
        end
      end

      assign read_data = {rest_read_q, macro_read_data};
    end else begin : g_no_rest
      assign read_data = macro_read_data;
    end

  end else begin : g_unsupported
    $error("bw_ram_2p: no macro tiling for DEPTH %0d", DEPTH);
  end

endmodule
