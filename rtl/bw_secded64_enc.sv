// SECDED (72,64) encoder

module bw_secded64_enc (
    input  logic [63:0] data_in,
    output logic [71:0] codeword_out
);

  localparam int unsigned DataW = 64;
  localparam int unsigned CheckW = 8;

  // Hsiao code, one data mask per check bit, check bit 7 first
  localparam logic [CheckW-1:0][DataW-1:0] CheckMask = {
    64'hf8ed348d221a4420,
    64'h7cdaaa4a91152210,
    64'h3eb65926488c9108,
    64'h1f71c711c4438884,
    64'h8f0fc0f03c207842,
    64'hc7003ff003e007c1,
    64'he300000fffe0003f,
    64'hf1000000001fffff
  };

  logic [CheckW-1:0] check;

  always_comb begin
    for (int check_index = 0; check_index < CheckW; check_index++) begin
      check[check_index] = ^(data_in & CheckMask[check_index]);
    end
  end

  assign codeword_out = {check, data_in};

endmodule
