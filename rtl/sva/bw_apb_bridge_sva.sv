// APB bridge checker

module bw_apb_bridge_sva
  import bw_pkg::*;
(
    input logic pclk,
    input logic presetn,
    input logic [11:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [31:0] prdata,
    input logic pready,
    input logic pslverr,
    input logic clk,
    input logic rst_n,
    input logic apb_cfg_req_valid,
    input logic cfg_apb_rsp_valid,
    input logic apb_req_q,
    input logic apb_ack,
    input reg_req_t apb_req_data_q,
    input logic core_take,
    input logic core_ack_q,
    input logic core_rsp_error_q,
    input logic [31:0] core_rsp_rdata_q
);

  logic outstanding_q;

  // Track the request in the core
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= 1'b0;
    end else if (apb_cfg_req_valid) begin
      outstanding_q <= 1'b1;
    end else if (cfg_apb_rsp_valid) begin
      outstanding_q <= 1'b0;
    end
  end

  // Check the master side of APB4
  a_enable_with_select :
  assert property (@(posedge pclk) disable iff (!presetn) penable |-> psel)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_setup_before_access :
  assert property (@(posedge pclk) disable iff (!presetn) $rose(penable) |-> $past(psel))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_access_held :
  assert property (@(posedge pclk) disable iff (!presetn)
                   psel && penable && !pready |=> psel && penable)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_access_stable :
  assert property (@(posedge pclk) disable iff (!presetn) psel && penable && !pready |=> $stable(
      {paddr, pwrite, pwdata, pstrb}
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Check the slave side of APB4
  a_ready_in_access :
  assert property (@(posedge pclk) disable iff (!presetn) pready |-> psel && penable)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_error_with_ready :
  assert property (@(posedge pclk) disable iff (!presetn) pslverr |-> pready)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_ready_single :
  assert property (@(posedge pclk) disable iff (!presetn) pready |=> !pready)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_rdata_quiet :
  assert property (@(posedge pclk) disable iff (!presetn)
                   !pready || pwrite || pslverr |-> prdata == '0)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Hold the bundled request and response across both resets. The request
  // is open from its launch until the core has taken it, and the
  // acknowledge from its launch until pclk has captured the response.
  a_request_held :
  assert property (@(posedge pclk) apb_req_q && $past(
      apb_req_q
  ) |-> apb_req_data_q === $past(
      apb_req_data_q
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_take_while_requested :
  assert property (@(posedge clk) core_take |-> apb_req_q)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_response_held :
  assert property (@(posedge clk) core_ack_q && $past(
      core_ack_q
  ) |-> {core_rsp_error_q, core_rsp_rdata_q} === $past(
      {core_rsp_error_q, core_rsp_rdata_q}
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Keep one request in the crossing

  a_request_after_ack :
  assert property (@(posedge pclk) disable iff (!presetn) $rose(apb_req_q) |-> $past(!apb_ack))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_one_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_q |-> !apb_cfg_req_valid)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_apb_rsp_valid |-> outstanding_q)
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_apb_bridge bw_apb_bridge_sva u_bw_apb_bridge_sva (
    .pclk(pclk),
    .presetn(presetn),
    .paddr(paddr),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .clk(clk),
    .rst_n(local_rst_n),
    .apb_cfg_req_valid(apb_cfg_req_valid),
    .cfg_apb_rsp_valid(cfg_apb_rsp_valid),
    .apb_req_q(apb_req_q),
    .apb_ack(apb_ack),
    .apb_req_data_q(apb_req_data_q),
    .core_take(core_take),
    .core_ack_q(core_ack_q),
    .core_rsp_error_q(core_rsp_error_q),
    .core_rsp_rdata_q(core_rsp_rdata_q)
);
