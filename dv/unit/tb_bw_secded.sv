// SECDED encoder and decoder unit test

module tb_bw_secded;

  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned RandomWords = 300;
  localparam int unsigned FullPairWords = 3;
  localparam int unsigned RandomPairs = 200;

  logic [63:0] enc64_data;
  logic [71:0] enc64_codeword;
  logic [71:0] dec64_codeword;
  logic [63:0] dec64_data;
  logic dec64_single;
  logic dec64_double;
  logic [7:0] dec64_syndrome;

  logic [31:0] enc32_data;
  logic [38:0] enc32_codeword;
  logic [38:0] dec32_codeword;
  logic [31:0] dec32_data;
  logic dec32_single;
  logic dec32_double;
  logic [6:0] dec32_syndrome;

  int unsigned errors;
  int unsigned checks;
  string test_name;

  bw_secded64_enc u_enc64 (
      .data_in     (enc64_data),
      .codeword_out(enc64_codeword)
  );

  bw_secded64_dec u_dec64 (
      .codeword_in (dec64_codeword),
      .data_out    (dec64_data),
      .single_error(dec64_single),
      .double_error(dec64_double),
      .syndrome    (dec64_syndrome)
  );

  bw_secded32_enc u_enc32 (
      .data_in     (enc32_data),
      .codeword_out(enc32_codeword)
  );

  bw_secded32_dec u_dec32 (
      .codeword_in (dec32_codeword),
      .data_out    (dec32_data),
      .single_error(dec32_single),
      .double_error(dec32_double),
      .syndrome    (dec32_syndrome)
  );

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  // Drive one code width through its encoder or decoder
  task automatic encode(input int data_w, input logic [63:0] data, output logic [71:0] codeword);
    if (data_w == 64) begin
      enc64_data = data;
      #1;
      codeword = enc64_codeword;
    end else begin
      enc32_data = data[31:0];
      #1;
      codeword = 72'(enc32_codeword);
    end
  endtask

  task automatic decode(input int data_w, input logic [71:0] codeword, output logic [63:0] data,
                        output logic single, output logic double, output logic [7:0] syndrome);
    if (data_w == 64) begin
      dec64_codeword = codeword;
      #1;
      data = dec64_data;
      single = dec64_single;
      double = dec64_double;
      syndrome = dec64_syndrome;
    end else begin
      dec32_codeword = codeword[38:0];
      #1;
      data = 64'(dec32_data);
      single = dec32_single;
      double = dec32_double;
      syndrome = 8'(dec32_syndrome);
    end
  endtask

  function automatic logic [63:0] random_data(input int data_w);
    logic [63:0] data;
    data = {$urandom(), $urandom()};
    return (data_w == 64) ? data : {32'h0, data[31:0]};
  endfunction

  // Clean words, every single flip and many double flips for one data word
  task automatic check_word(input int data_w, input logic [63:0] data, input bit all_pairs);
    int code_w;
    logic [71:0] codeword;
    logic [63:0] decoded;
    logic single;
    logic double;
    logic [7:0] syndrome;
    logic [7:0] seen[int unsigned];

    code_w = (data_w == 64) ? 72 : 39;
    encode(data_w, data, codeword);

    checks++;
    if ((codeword & ((72'(1) << data_w) - 1)) !== 72'(data) || (codeword >> code_w) !== '0) begin
      fail($sformatf("%0d: codeword %h does not carry data %h", data_w, codeword, data));
    end

    decode(data_w, codeword, decoded, single, double, syndrome);
    checks++;
    if (decoded !== data || single || double || syndrome !== '0) begin
      fail($sformatf(
           "%0d: clean word %h decoded as %h single %b double %b syndrome %h",
           data_w,
           data,
           decoded,
           single,
           double,
           syndrome
           ));
    end

    for (int position = 0; position < code_w; position++) begin
      logic [71:0] flipped;
      flipped = codeword ^ (72'(1) << position);
      decode(data_w, flipped, decoded, single, double, syndrome);
      checks++;
      if (decoded !== data || !single || double) begin
        fail($sformatf(
             "%0d: flip at %0d of %h decoded as %h single %b double %b",
             data_w,
             position,
             data,
             decoded,
             single,
             double
             ));
      end
      if ($countones(syndrome) % 2 != 1) begin
        fail($sformatf("%0d: flip at %0d gave even syndrome %h", data_w, position, syndrome));
      end
      if (position >= data_w && syndrome !== 8'(1) << (position - data_w)) begin
        fail($sformatf("%0d: check-bit flip at %0d gave syndrome %h", data_w, position, syndrome));
      end
      if (seen.exists(syndrome)) begin
        fail($sformatf(
             "%0d: flips at %0d and %0d share syndrome %h",
             data_w,
             seen[syndrome],
             position,
             syndrome
             ));
      end
      seen[syndrome] = 8'(position);
    end

    for (int pair = 0; pair < (all_pairs ? code_w * code_w : RandomPairs); pair++) begin
      int first;
      int second;
      logic [71:0] flipped;
      if (all_pairs) begin
        first  = pair / code_w;
        second = pair % code_w;
        if (second <= first) begin
          continue;
        end
      end else begin
        first  = $urandom_range(code_w - 1);
        second = $urandom_range(code_w - 2);
        if (second >= first) begin
          second++;
        end
      end
      flipped = codeword ^ (72'(1) << first) ^ (72'(1) << second);
      decode(data_w, flipped, decoded, single, double, syndrome);
      checks++;
      if (single || !double || syndrome === '0 || $countones(syndrome) % 2 != 0) begin
        fail($sformatf(
             "%0d: flips at %0d and %0d of %h gave single %b double %b syndrome %h",
             data_w,
             first,
             second,
             data,
             single,
             double,
             syndrome
             ));
      end
    end
  endtask

  // The code is linear, so the check bits of a XOR b are the XOR of theirs
  task automatic check_linear(input int data_w);
    logic [63:0] first;
    logic [63:0] second;
    logic [71:0] first_codeword;
    logic [71:0] second_codeword;
    logic [71:0] sum_codeword;

    first  = random_data(data_w);
    second = random_data(data_w);
    encode(data_w, first, first_codeword);
    encode(data_w, second, second_codeword);
    encode(data_w, first ^ second, sum_codeword);
    checks++;
    if (sum_codeword !== (first_codeword ^ second_codeword)) begin
      fail($sformatf("%0d: encoder is not linear for %h and %h", data_w, first, second));
    end
  endtask

  initial begin
    int widths[2];

    errors = 0;
    checks = 0;
    widths = '{64, 32};
    if (!$value$plusargs("TEST_NAME=%s", test_name)) begin
      test_name = "tb_bw_secded";
    end

    foreach (widths[index]) begin
      int data_w;
      data_w = widths[index];
      $display("%s: (%0d) directed words with every double flip", test_name, data_w);
      check_word(data_w, 64'h0, 1'b1);
      check_word(data_w, (data_w == 64) ? '1 : 64'hFFFF_FFFF, 1'b1);
      for (int word = 0; word < FullPairWords; word++) begin
        check_word(data_w, random_data(data_w), 1'b1);
      end

      $display("%s: (%0d) walking ones", test_name, data_w);
      for (int position = 0; position < data_w; position++) begin
        check_word(data_w, 64'(1) << position, 1'b0);
      end

      $display("%s: (%0d) %0d random words", test_name, data_w, RandomWords);
      for (int word = 0; word < RandomWords; word++) begin
        check_word(data_w, random_data(data_w), 1'b0);
        check_linear(data_w);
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
