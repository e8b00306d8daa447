// Chain descriptor store

module bw_buffer_mgr_chain
  import bw_pkg::*;
#(
    localparam int unsigned ChainAddrW = $clog2(NumSlots * NumLinks)
) (
    input logic clk,
    input logic rst_n,

    // Descriptor writes
    input logic wr_chain_req_valid,
    input logic [ChainAddrW-1:0] wr_chain_req_addr,
    input chain_desc_t wr_chain_req_desc,
    output logic chain_wr_req_grant,

    // Lane reads
    input logic [NumUplinks-1:0] lane_chain_req_valid,
    input logic [NumUplinks-1:0][ChainAddrW-1:0] lane_chain_req_addr,
    output logic [NumUplinks-1:0] chain_lane_req_grant,

    // Release engine reads
    input logic rel_chain_req_valid,
    input logic [ChainAddrW-1:0] rel_chain_req_addr,
    input logic rel_chain_req_poisoned,
    output logic chain_rel_req_grant,

    // Decoded reads, four cycles after grant
    output logic chain_rsp_valid_s5,
    output logic chain_rsp_release_s5,
    output logic [1:0] chain_rsp_lane_s5,
    output logic [NumUplinks-1:0] chain_rsp_lanes_s5,
    output logic chain_rsp_poisoned_s5,
    output chain_desc_t chain_rsp_desc_s5,
    output logic chain_rsp_corrected_s5,
    output logic chain_rsp_uncorrectable_s5,

    // Error queue room
    input logic ecc_chain_room
);

  localparam int unsigned ChainEntries = NumSlots * NumLinks;
  localparam int unsigned CodeDataW = 64;
  localparam int unsigned CheckW = 8;
  localparam int unsigned PadW = CodeDataW - ChainDescW;
  localparam int unsigned StoredW = ChainDescW + CheckW;

  // Clients, in arbiter order
  localparam int unsigned ClientWrite = 0;
  localparam int unsigned ClientLane = 1;
  localparam int unsigned ClientRelease = ClientLane + NumUplinks;
  localparam int unsigned Clients = ClientRelease + 1;

  logic [Clients-1:0] client_req;
  logic [Clients-1:0] client_grant;

  // Access stage
  logic access_en_s1;
  logic access_we_s1;
  logic access_read_s1;
  logic [ChainAddrW-1:0] access_addr_s1;
  logic [1:0] access_lane_s1;
  logic [CodeDataW+CheckW-1:0] write_codeword_s1;
  logic [StoredW-1:0] write_stored_s1;
  logic unused_pad_s1;

  // Read pipeline
  logic read_s2;
  logic release_s2;
  logic poisoned_s2;
  logic [1:0] lane_s2;
  logic [StoredW-1:0] ram_rdata_s2;
  logic read_s3;
  logic release_s3;
  logic poisoned_s3;
  logic [1:0] lane_s3;
  logic [StoredW-1:0] stored_s3;
  logic read_s4;
  logic release_s4;
  logic poisoned_s4;
  logic [1:0] lane_s4;
  logic [StoredW-1:0] stored_s4;

  // Decode stage
  logic [CodeDataW-1:0] fixed_s4;
  logic single_s4;
  logic double_s4;
  logic pad_flip_s4;

  // Gate reads on error room
  always_comb begin
    client_req = '0;
    client_req[ClientWrite] = wr_chain_req_valid;
    for (int lane = 0; lane < NumUplinks; lane++) begin
      client_req[ClientLane+lane] = lane_chain_req_valid[lane] && ecc_chain_room;
    end
    client_req[ClientRelease] = rel_chain_req_valid && ecc_chain_room;
  end

  bw_buffer_mgr_arb #(
      .N(Clients)
  ) u_arb (
      .clk  (clk),
      .rst_n(rst_n),
      .req  (client_req),
      .grant(client_grant)
  );

  assign chain_wr_req_grant   = client_grant[ClientWrite];
  assign chain_lane_req_grant = client_grant[ClientRelease-1:ClientLane];
  assign chain_rel_req_grant  = client_grant[ClientRelease];

  // Select the granted address
  always_comb begin
    access_addr_s1 = wr_chain_req_addr;
    access_lane_s1 = '0;
    for (int lane = 0; lane < NumUplinks; lane++) begin
      if (client_grant[ClientLane+lane]) begin
        access_addr_s1 = lane_chain_req_addr[lane];
        access_lane_s1 = 2'(lane);
      end
    end
    if (client_grant[ClientRelease]) begin
      access_addr_s1 = rel_chain_req_addr;
    end
  end

  assign access_en_s1   = client_grant != '0;
  assign access_we_s1   = client_grant[ClientWrite];
  assign access_read_s1 = access_en_s1 && !access_we_s1;

  // Encode with the (72,64) code and store only the descriptor bits and check bits. The
  // padding bits are always zero, so they need no storage and the word fits two macro columns.
  bw_secded64_enc u_enc (
      .data_in     ({{PadW{1'b0}}, wr_chain_req_desc}),
      .codeword_out(write_codeword_s1)
  );

  assign write_stored_s1 = {
    write_codeword_s1[CodeDataW+:CheckW], write_codeword_s1[ChainDescW-1:0]
  };
  assign unused_pad_s1 = ^write_codeword_s1[CodeDataW-1:ChainDescW];

  bw_ram_1p #(
      .DEPTH(ChainEntries),
      .WIDTH(StoredW)
  ) u_chain_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (access_en_s1),
      .we   (access_we_s1),
      .addr (access_addr_s1),
      .wdata(write_stored_s1),
      .rdata(ram_rdata_s2)
  );

  // Carry the read tag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s2 <= 1'b0;
      read_s3 <= 1'b0;
      read_s4 <= 1'b0;
      chain_rsp_valid_s5 <= 1'b0;
      chain_rsp_lanes_s5 <= '0;
    end else begin
      read_s2 <= access_read_s1;
      read_s3 <= read_s2;
      read_s4 <= read_s3;
      chain_rsp_valid_s5 <= read_s4;
      chain_rsp_lanes_s5 <= (read_s4 && !release_s4) ? NumUplinks'(1) << lane_s4 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (access_read_s1) begin
      release_s2  <= client_grant[ClientRelease];
      poisoned_s2 <= rel_chain_req_poisoned;
      lane_s2     <= access_lane_s1;
    end
    if (read_s2) begin
      stored_s3   <= ram_rdata_s2;
      release_s3  <= release_s2;
      poisoned_s3 <= poisoned_s2;
      lane_s3     <= lane_s2;
    end
  end

  // Hold the word a cycle longer, so a chain read returns with the bank reads
  always_ff @(posedge clk) begin
    if (read_s3) begin
      stored_s4   <= stored_s3;
      release_s4  <= release_s3;
      poisoned_s4 <= poisoned_s3;
      lane_s4     <= lane_s3;
    end
  end

  // Decode the registered word
  bw_secded64_dec u_dec (
      .codeword_in ({stored_s4[ChainDescW+:CheckW], {PadW{1'b0}}, stored_s4[ChainDescW-1:0]}),
      .data_out    (fixed_s4),
      .single_error(single_s4),
      .double_error(double_s4),
      .syndrome    ()
  );

  // A syndrome that points at a padding bit comes from three or more flips
  assign pad_flip_s4 = fixed_s4[CodeDataW-1:ChainDescW] != '0;

  always_ff @(posedge clk) begin
    if (read_s4) begin
      chain_rsp_release_s5 <= release_s4;
      chain_rsp_poisoned_s5 <= poisoned_s4;
      chain_rsp_lane_s5 <= lane_s4;
      chain_rsp_desc_s5 <= chain_desc_t'(fixed_s4[ChainDescW-1:0]);
      chain_rsp_corrected_s5 <= single_s4 && !pad_flip_s4;
      chain_rsp_uncorrectable_s5 <= double_s4 || pad_flip_s4;
    end
  end

endmodule
