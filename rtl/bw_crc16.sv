// CRC-16 next-state logic

module bw_crc16 #(
    parameter int unsigned DATA_W = 32
) (
    input  logic [      15:0] crc_in,
    input  logic [DATA_W-1:0] data,
    output logic [      15:0] crc_out
);

  localparam logic [15:0] Polynomial = 16'h1021;

  // Shift in data, MSB first
  always_comb begin
    logic [15:0] crc;
    logic feedback;

    crc = crc_in;
    for (int bit_index = DATA_W - 1; bit_index >= 0; bit_index--) begin
      feedback = crc[15] ^ data[bit_index];
      crc = {crc[14:0], 1'b0} ^ (feedback ? Polynomial : 16'h0000);
    end
    crc_out = crc;
  end

endmodule
