// Two-port RAM wrapper checker

module bw_ram_2p_sva #(
    parameter  int unsigned DEPTH = 128,
    localparam int unsigned AddrW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic write_en,
    input logic [AddrW-1:0] write_addr,
    input logic read_en,
    input logic [AddrW-1:0] read_addr
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Known controls inside the array
  a_write_known :
  assert property (!$isunknown(write_en) && (write_en -> !$isunknown(write_addr)))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_read_known :
  assert property (!$isunknown(read_en) && (read_en -> !$isunknown(read_addr)))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_write_in_range :
  assert property (write_en |-> 32'(write_addr) < DEPTH)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_read_in_range :
  assert property (read_en |-> 32'(read_addr) < DEPTH)
  else bw_sva_pkg::fail($sformatf("%m"));

  // The word read from an address written in the same cycle is undefined
  a_no_read_of_write :
  assert property (!(read_en && write_en && read_addr == write_addr))
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_ram_2p bw_ram_2p_sva #(
    .DEPTH(DEPTH)
) u_bw_ram_2p_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .write_en  (write_en),
    .write_addr(write_addr),
    .read_en   (read_en),
    .read_addr (read_addr)
);
