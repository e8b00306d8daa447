// SECDED (72,64) decoder

module bw_secded64_dec (
    input  logic [71:0] codeword_in,
    output logic [63:0] data_out,
    output logic        single_error,
    output logic        double_error,
    output logic [ 7:0] syndrome
);

  localparam int unsigned DataW = 64;
  localparam int unsigned CheckW = 8;

  // Same table as bw_secded64_enc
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

  logic [DataW-1:0] data;
  logic [CheckW-1:0] check;
  logic [DataW-1:0] data_flip;
  logic check_hit;

  assign data  = codeword_in[DataW-1:0];
  assign check = codeword_in[DataW+:CheckW];

  // Recompute the check bits
  always_comb begin
    for (int check_index = 0; check_index < CheckW; check_index++) begin
      syndrome[check_index] = ^(data & CheckMask[check_index]) ^ check[check_index];
    end
  end

  // Match data columns
  always_comb begin
    for (int data_index = 0; data_index < DataW; data_index++) begin
      logic [CheckW-1:0] column;
      for (int check_index = 0; check_index < CheckW; check_index++) begin
        column[check_index] = CheckMask[check_index][data_index];
      end
      data_flip[data_index] = syndrome == column;
    end
  end

  // An error in a check bit gives a one-hot syndrome
  assign check_hit = (syndrome != '0) && ((syndrome & (syndrome - 1'b1)) == '0);

  assign data_out = data ^ data_flip;
  assign single_error = check_hit || (data_flip != '0);
  assign double_error = (syndrome != '0) && !single_error;

endmodule
