// Chain descriptor store checker

module bw_buffer_mgr_chain_sva
  import bw_pkg::*;
#(
    localparam int unsigned ChainAddrW = $clog2(NumSlots * NumLinks)
) (
    input logic clk,
    input logic rst_n,

    input logic wr_chain_req_valid,
    input logic [ChainAddrW-1:0] wr_chain_req_addr,
    input chain_desc_t wr_chain_req_desc,
    input logic chain_wr_req_grant,
    input logic [NumUplinks-1:0] lane_chain_req_valid,
    input logic [NumUplinks-1:0] chain_lane_req_grant,
    input logic rel_chain_req_valid,
    input logic chain_rel_req_grant,

    input logic chain_rsp_valid_s5,
    input logic chain_rsp_release_s5,
    input logic [1:0] chain_rsp_lane_s5,
    input logic [NumUplinks-1:0] chain_rsp_lanes_s5,
    input chain_desc_t chain_rsp_desc_s5,
    input logic chain_rsp_corrected_s5,
    input logic chain_rsp_uncorrectable_s5,
    input logic ecc_chain_room,

    // Access stage inside the block
    input logic access_read_s1,
    input logic [ChainAddrW-1:0] access_addr_s1,
    input logic [1:0] access_lane_s1
);

  localparam int unsigned ChainEntries = NumSlots * NumLinks;

  // Descriptors as written, never reset, because the RAM keeps them across a core reset
  chain_desc_t written_q[ChainEntries];
  bit written_valid_q[ChainEntries];

  logic [NumUplinks+1:0] grants;
  logic read_known_s1;
  chain_desc_t read_expected_s1;
  logic read_release_s1;

  assign grants = {chain_rel_req_grant, chain_lane_req_grant, chain_wr_req_grant};
  assign read_release_s1 = chain_rel_req_grant;

  always_ff @(posedge clk) begin
    if (chain_wr_req_grant) begin
      written_q[wr_chain_req_addr] <= wr_chain_req_desc;
      written_valid_q[wr_chain_req_addr] <= 1'b1;
    end
  end

  assign read_known_s1 = access_read_s1 && written_valid_q[access_addr_s1];
  assign read_expected_s1 = written_q[access_addr_s1];

  // One access per cycle, and only for a requester
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grants))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_grant_write :
  assert property (@(posedge clk) disable iff (!rst_n) chain_wr_req_grant |-> wr_chain_req_valid)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_grant_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (chain_lane_req_grant & ~lane_chain_req_valid) == '0)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_grant_release :
  assert property (@(posedge clk) disable iff (!rst_n) chain_rel_req_grant |-> rel_chain_req_valid)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Reads wait for room in the error event queue
  a_read_needs_room :
  assert property (@(posedge clk) disable iff (!rst_n) access_read_s1 |-> ecc_chain_room)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Every read returns decoded after exactly four more cycles, to its own reader
  a_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
                   access_read_s1 |-> ##4 chain_rsp_valid_s5 &&
                   chain_rsp_release_s5 == $past(
      read_release_s1, 4
  ) && (chain_rsp_release_s5 || chain_rsp_lane_s5 == $past(
      access_lane_s1, 4
  )))
  else bw_sva_pkg::fail($sformatf("%m"));

  // The one-hot lane of a response names its reader
  a_lanes_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chain_rsp_lanes_s5 == ((chain_rsp_valid_s5 && !chain_rsp_release_s5) ?
                                          NumUplinks'(1) << chain_rsp_lane_s5 : '0))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_no_stray_response :
  assert property (@(posedge clk) disable iff (!rst_n) chain_rsp_valid_s5 |-> $past(
      access_read_s1, 4
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

  // A read is corrected or uncorrectable, never both
  a_one_verdict :
  assert property (@(posedge clk) disable iff (!rst_n)
                   chain_rsp_valid_s5 |-> !(chain_rsp_corrected_s5 && chain_rsp_uncorrectable_s5))
  else bw_sva_pkg::fail($sformatf("%m"));

  // A read that is not uncorrectable returns the descriptor as written
  a_read_as_written :
  assert property (@(posedge clk) disable iff (!rst_n)
                   read_known_s1 |-> ##4 chain_rsp_uncorrectable_s5 ||
                   chain_rsp_desc_s5 == $past(
      read_expected_s1, 4
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_buffer_mgr_chain bw_buffer_mgr_chain_sva u_bw_buffer_mgr_chain_sva (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .wr_chain_req_valid        (wr_chain_req_valid),
    .wr_chain_req_addr         (wr_chain_req_addr),
    .wr_chain_req_desc         (wr_chain_req_desc),
    .chain_wr_req_grant        (chain_wr_req_grant),
    .lane_chain_req_valid      (lane_chain_req_valid),
    .chain_lane_req_grant      (chain_lane_req_grant),
    .rel_chain_req_valid       (rel_chain_req_valid),
    .chain_rel_req_grant       (chain_rel_req_grant),
    .chain_rsp_valid_s5        (chain_rsp_valid_s5),
    .chain_rsp_release_s5      (chain_rsp_release_s5),
    .chain_rsp_lane_s5         (chain_rsp_lane_s5),
    .chain_rsp_lanes_s5        (chain_rsp_lanes_s5),
    .chain_rsp_desc_s5         (chain_rsp_desc_s5),
    .chain_rsp_corrected_s5    (chain_rsp_corrected_s5),
    .chain_rsp_uncorrectable_s5(chain_rsp_uncorrectable_s5),
    .ecc_chain_room            (ecc_chain_room),
    .access_read_s1            (access_read_s1),
    .access_addr_s1            (access_addr_s1),
    .access_lane_s1            (access_lane_s1)
);
