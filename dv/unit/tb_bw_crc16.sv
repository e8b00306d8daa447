// CRC-16 unit test

module tb_bw_crc16;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned Words = 2000;
  localparam logic [15:0] CheckValue = 16'h29B1;

  logic [15:0] crc8_in;
  logic [7:0] crc8_data;
  logic [15:0] crc8_out;
  logic [15:0] crc32_in;
  logic [31:0] crc32_data;
  logic [15:0] crc32_out;
  logic [15:0] crc72_in;
  logic [71:0] crc72_data;
  logic [15:0] crc72_out;

  int unsigned errors;
  int unsigned checks;
  string test_name;

  bw_crc16 #(
      .DATA_W(8)
  ) u_crc8 (
      .crc_in (crc8_in),
      .data   (crc8_data),
      .crc_out(crc8_out)
  );

  bw_crc16 #(
      .DATA_W(32)
  ) u_crc32 (
      .crc_in (crc32_in),
      .data   (crc32_data),
      .crc_out(crc32_out)
  );

  bw_crc16 #(
      .DATA_W(72)
  ) u_crc72 (
      .crc_in (crc72_in),
      .data   (crc72_data),
      .crc_out(crc72_out)
  );

  // Reference, one byte at a time as in the usual software loop
  function automatic logic [15:0] model_byte(input logic [15:0] crc, input logic [7:0] value);
    crc = crc ^ {value, 8'h00};
    repeat (8) begin
      if (crc[15]) begin
        crc = (crc << 1) ^ 16'h1021;
      end else begin
        crc = crc << 1;
      end
    end
    return crc;
  endfunction

  task automatic expect_crc(input string what, input logic [15:0] observed,
                            input logic [15:0] expected);
    checks++;
    if (observed !== expected) begin
      errors++;
      $error("%s: crc %h, expected %h", what, observed, expected);
    end
  endtask

  initial begin
    logic [15:0] model_crc;
    logic [15:0] chained;
    logic [71:0] message;

    errors = 0;
    checks = 0;
    if (!$value$plusargs("TEST_NAME=%s", test_name)) begin
      test_name = "tb_bw_crc16";
    end

    // Check value of "123456789"
    $display("%s: check value", test_name);
    message   = "123456789";
    model_crc = 16'hFFFF;
    for (int index = 8; index >= 0; index--) begin
      model_crc = model_byte(model_crc, message[index*8+:8]);
    end
    expect_crc("model check value", model_crc, CheckValue);
    crc72_in   = 16'hFFFF;
    crc72_data = message;
    #1;
    expect_crc("72-bit check value", crc72_out, CheckValue);

    chained = 16'hFFFF;
    for (int index = 8; index >= 0; index--) begin
      crc8_in   = chained;
      crc8_data = message[index*8+:8];
      #1;
      chained = crc8_out;
    end
    expect_crc("8-bit check value", chained, CheckValue);

    // Random word streams
    $display("%s: %0d random words", test_name, Words);
    model_crc = 16'hFFFF;
    chained   = 16'hFFFF;
    for (int word = 0; word < Words; word++) begin
      crc32_in   = chained;
      crc32_data = $urandom();
      crc72_in   = $urandom();
      crc72_data = {$urandom(), $urandom(), $urandom()};
      #1;
      for (int index = 3; index >= 0; index--) begin
        model_crc = model_byte(model_crc, crc32_data[index*8+:8]);
      end
      expect_crc("32-bit stream", crc32_out, model_crc);
      chained = crc32_out;

      begin
        logic [15:0] single;
        single = crc72_in;
        for (int index = 8; index >= 0; index--) begin
          single = model_byte(single, crc72_data[index*8+:8]);
        end
        expect_crc("72-bit word", crc72_out, single);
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
