// Page RAM probe for error injection

module bw_adm_ram_probe (
    input logic clk,
    input logic ce_in,
    input logic we_in,
    input logic [10:0] addr_in
);
  import bw_tb_pkg::*;
  import bw_ram_probe_pkg::*;

  int bank = -1;
  int column = -1;
  bit descriptor;

  // Place this macro from its instance path
  initial begin
    string path;
    path = $sformatf("%m");
    bank = index_after(path, "g_bank[");
    column = index_after(path, "g_column[");
    descriptor = contains(path, "desc");
    if (bank >= 0 && column >= 0) bw_adm_ram::probes++;
  end

  // Flip the requested bit. The storage is reached by an upward name and not through a ref
  // port, because Verilator passes an unpacked ref port by value when modules are not inlined,
  // and the flip then copies the probe's stale array over the whole macro.
  always @(bw_adm_ram::request) begin
    if (bank == int'(bw_adm_ram::request_bank) && descriptor == bw_adm_ram::request_descriptor &&
        column == int'(bw_adm_ram::request_column)) begin
      fakeram7_2048x39.mem[bw_adm_ram::request_row][bw_adm_ram::request_bit] =
          ~fakeram7_2048x39.mem[bw_adm_ram::request_row][bw_adm_ram::request_bit];
      bw_adm_ram::served++;
    end
  end

  // Log page writes from the first data column
  always @(posedge clk) begin
    if (ce_in && we_in && !descriptor && column == 0 && bank >= 0)
      bw_adm_ram::page_writes.push_back({2'(bank), addr_in});
  end
endmodule

bind fakeram7_2048x39 bw_adm_ram_probe adm_probe (
    .clk    (clk),
    .ce_in  (ce_in),
    .we_in  (we_in),
    .addr_in(addr_in)
);
