// CRC-32 next-state logic, reflected

module bw_crc32 #(
    parameter int unsigned DATA_W = 64
) (
    input  logic [      31:0] crc_in,
    input  logic [DATA_W-1:0] data,
    output logic [      31:0] crc_out
);

  localparam logic [31:0] Polynomial = 32'hEDB88320;

  if (DATA_W % 8 != 0) begin : g_bad_width
    $error("bw_crc32: DATA_W %0d is not a whole number of bytes", DATA_W);
  end

  // Shift in bytes from data[7:0] up, each least significant bit first
  always_comb begin
    logic [31:0] crc;
    logic feedback;

    crc = crc_in;
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      feedback = crc[0] ^ data[bit_index];
      crc = {1'b0, crc[31:1]} ^ (feedback ? Polynomial : 32'h0000_0000);
    end
    crc_out = crc;
  end

endmodule
