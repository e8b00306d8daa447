// SECDED (39,32) encoder

module bw_secded32_enc (
    input  logic [31:0] data_in,
    output logic [38:0] codeword_out
);

  localparam int unsigned DataW = 32;
  localparam int unsigned CheckW = 7;

  // Hsiao code, one data mask per check bit, check bit 6 first
  localparam logic [CheckW-1:0][DataW-1:0] CheckMask = {
    32'hfa691a40, 32'hd5549524, 32'hacb24c92, 32'h638e2389, 32'h1f81e078, 32'h007fe007, 32'h00001fff
  };

  logic [CheckW-1:0] check;

  always_comb begin
    for (int check_index = 0; check_index < CheckW; check_index++) begin
      check[check_index] = ^(data_in & CheckMask[check_index]);
    end
  end

  assign codeword_out = {check, data_in};

endmodule
