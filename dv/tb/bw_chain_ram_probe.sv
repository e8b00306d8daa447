// Chain descriptor RAM probe for error injection

`timescale 1ps / 1ps

package bw_chain_ram;
  import bw_tb_pkg::*;

  // The RAM holds one word per slot and link at slot * 24 + link, tiled over macros of 256
  // words and 32 bits
  localparam int unsigned Links = 24;
  localparam int unsigned MacroDepth = 256;
  localparam int unsigned MacroWidth = 32;

  int unsigned probes;
  int unsigned request_row;
  int unsigned request_column;
  int unsigned request_address;
  int unsigned request_bit;
  event request;
  int unsigned served;

  // Flip one stored bit of the descriptor of a slot and link
  task automatic flip(int unsigned slot, int unsigned link, int unsigned position);
    int unsigned entry;
    int unsigned served_before;
    entry = slot * Links + link;
    served_before = served;
    request_row = entry / MacroDepth;
    request_address = entry % MacroDepth;
    request_column = position / MacroWidth;
    request_bit = position % MacroWidth;
    ->request;
    #1ps;
    bw_report::check(served == served_before + 1, $sformatf(
                     "chain RAM probe did not flip bit %0d of slot %0d link %0d (%0d probes bound)",
                     position,
                     slot,
                     link,
                     probes
                     ));
  endtask
endpackage

module bw_chain_ram_probe;
  int row = -1;
  int column = -1;

  // Place this macro from its instance path
  initial begin
    string path;
    path = $sformatf("%m");
    if (bw_ram_probe_pkg::index_after(path, "u_chain_ram.g_macros.g_row[") >= 0) begin
      row = bw_ram_probe_pkg::index_after(path, "g_row[");
      column = bw_ram_probe_pkg::index_after(path, "g_column[");
      if (row >= 0 && column >= 0) bw_chain_ram::probes++;
    end
  end

  // Flip the requested bit through an upward name, as the page RAM probe does
  always @(bw_chain_ram::request) begin
    if (row == int'(bw_chain_ram::request_row) && column == int'(bw_chain_ram::request_column)) begin
      fakeram7_256x32.mem[bw_chain_ram::request_address][bw_chain_ram::request_bit] =
          ~fakeram7_256x32.mem[bw_chain_ram::request_address][bw_chain_ram::request_bit];
      bw_chain_ram::served++;
    end
  end
endmodule

bind fakeram7_256x32 bw_chain_ram_probe chain_probe ();
