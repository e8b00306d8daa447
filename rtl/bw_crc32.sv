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
  function automatic logic [31:0] crc_serial(input logic [31:0] crc_start,
                                             input logic [DATA_W-1:0] data_in);
    logic [31:0] crc;
    logic feedback;
    crc = crc_start;
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      feedback = crc[0] ^ data_in[bit_index];
      crc = {1'b0, crc[31:1]} ^ (feedback ? Polynomial : 32'h0000_0000);
    end
    return crc;
  endfunction

  // Masks of the state and data bits that each output bit takes, from the serial form
  function automatic logic [31:0][31:0] state_masks();
    logic [31:0][31:0] masks;
    logic [31:0] column;
    for (int state_bit = 0; state_bit < 32; state_bit++) begin
      column = crc_serial(32'(1) << state_bit, '0);
      for (int out_bit = 0; out_bit < 32; out_bit++) begin
        masks[out_bit][state_bit] = column[out_bit];
      end
    end
    return masks;
  endfunction

  function automatic logic [31:0][DATA_W-1:0] data_masks();
    logic [31:0][DATA_W-1:0] masks;
    logic [31:0] column;
    for (int data_bit = 0; data_bit < DATA_W; data_bit++) begin
      column = crc_serial('0, DATA_W'(1) << data_bit);
      for (int out_bit = 0; out_bit < 32; out_bit++) begin
        masks[out_bit][data_bit] = column[out_bit];
      end
    end
    return masks;
  endfunction

  localparam logic [31:0][31:0] StateMasks = state_masks();
  localparam logic [31:0][DATA_W-1:0] DataMasks = data_masks();

  // Form each output bit as one XOR reduction. The bit-serial loop synthesized into XOR
  // chains about twenty gates deep, which did not fit the cycle.
  always_comb begin
    for (int out_bit = 0; out_bit < 32; out_bit++) begin
      crc_out[out_bit] = ^(crc_in & StateMasks[out_bit]) ^ ^(data & DataMasks[out_bit]);
    end
  end

endmodule
