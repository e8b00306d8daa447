// SECDED (39,32) decoder

module bw_secded32_dec (
    input  logic [38:0] codeword_in,
    output logic [31:0] data_out,
    output logic        single_error,
    output logic        double_error,
    output logic [ 6:0] syndrome
);

  localparam int unsigned DataW = 32;
  localparam int unsigned CheckW = 7;

  // Same table as bw_secded32_enc
  localparam logic [CheckW-1:0][DataW-1:0] CheckMask = {
    32'hfa691a40, 32'hd5549524, 32'hacb24c92, 32'h638e2389, 32'h1f81e078, 32'h007fe007, 32'h00001fff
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
