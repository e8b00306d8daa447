// CRC-32 unit test

module tb_bw_crc32;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned Words = 2000;
  localparam logic [31:0] CheckValue = 32'hCBF43926;

  logic [31:0] crc8_in;
  logic [7:0] crc8_data;
  logic [31:0] crc8_out;
  logic [31:0] crc32_in;
  logic [31:0] crc32_data;
  logic [31:0] crc32_out;
  logic [31:0] crc64_in;
  logic [63:0] crc64_data;
  logic [31:0] crc64_out;

  int unsigned errors;
  int unsigned checks;
  string test_name;

  bw_crc32 #(
      .DATA_W(8)
  ) u_crc8 (
      .crc_in (crc8_in),
      .data   (crc8_data),
      .crc_out(crc8_out)
  );

  bw_crc32 #(
      .DATA_W(32)
  ) u_crc32 (
      .crc_in (crc32_in),
      .data   (crc32_data),
      .crc_out(crc32_out)
  );

  bw_crc32 #(
      .DATA_W(64)
  ) u_crc64 (
      .crc_in (crc64_in),
      .data   (crc64_data),
      .crc_out(crc64_out)
  );

  // Reference, one byte at a time as in zlib's bitwise loop
  function automatic logic [31:0] model_byte(input logic [31:0] crc, input logic [7:0] value);
    crc = crc ^ {24'h000000, value};
    repeat (8) begin
      if (crc[0]) begin
        crc = (crc >> 1) ^ 32'hEDB88320;
      end else begin
        crc = crc >> 1;
      end
    end
    return crc;
  endfunction

  task automatic expect_crc(input string what, input logic [31:0] observed,
                            input logic [31:0] expected);
    checks++;
    if (observed !== expected) begin
      errors++;
      $error("%s: crc %h, expected %h", what, observed, expected);
    end
  endtask

  initial begin
    logic [31:0] model_crc;
    logic [31:0] chained;
    logic [7:0] message[9];

    errors = 0;
    checks = 0;
    if (!$value$plusargs("TEST_NAME=%s", test_name)) begin
      test_name = "tb_bw_crc32";
    end

    // Check value of "123456789", eight bytes through the 64-bit instance and one through the 8-bit
    $display("%s: check value", test_name);
    for (int index = 0; index < 9; index++) begin
      message[index] = 8'h31 + 8'(index);
    end
    model_crc = 32'hFFFF_FFFF;
    foreach (message[index]) begin
      model_crc = model_byte(model_crc, message[index]);
    end
    expect_crc("model check value", ~model_crc, CheckValue);

    crc64_in = 32'hFFFF_FFFF;
    for (int index = 0; index < 8; index++) begin
      crc64_data[index*8+:8] = message[index];
    end
    #1;
    crc8_in   = crc64_out;
    crc8_data = message[8];
    #1;
    expect_crc("64-bit check value", ~crc8_out, CheckValue);

    chained = 32'hFFFF_FFFF;
    for (int index = 0; index < 8; index += 4) begin
      crc32_in   = chained;
      crc32_data = {message[index+3], message[index+2], message[index+1], message[index]};
      #1;
      chained = crc32_out;
    end
    crc8_in   = chained;
    crc8_data = message[8];
    #1;
    expect_crc("32-bit check value", ~crc8_out, CheckValue);

    // Random word streams
    $display("%s: %0d random words", test_name, Words);
    model_crc = 32'hFFFF_FFFF;
    chained   = 32'hFFFF_FFFF;
    for (int word = 0; word < Words; word++) begin
      crc64_in   = chained;
      crc64_data = {$urandom(), $urandom()};
      crc32_in   = $urandom();
      crc32_data = $urandom();
      #1;
      for (int index = 0; index < 8; index++) begin
        model_crc = model_byte(model_crc, crc64_data[index*8+:8]);
      end
      expect_crc("64-bit stream", crc64_out, model_crc);
      chained = crc64_out;

      begin
        logic [31:0] single;
        single = crc32_in;
        for (int index = 0; index < 4; index++) begin
          single = model_byte(single, crc32_data[index*8+:8]);
        end
        expect_crc("32-bit word", crc32_out, single);
      end
    end

    $display("%s: %0d checks, %0d errors", test_name, checks, errors);
    if (errors == 0 && checks > 0 && bw_sva_pkg::failures == 0) begin
      $display("TEST PASSED: %s", test_name);
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %s", test_name);
    end
  end

endmodule
