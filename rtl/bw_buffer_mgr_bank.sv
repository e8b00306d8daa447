// Page buffer bank

module bw_buffer_mgr_bank
  import bw_pkg::*;
#(
    localparam int unsigned CodewordsPerPage = HitsPerPage / 2,
    localparam int unsigned DataCodewordW = 72,
    localparam int unsigned RowDataW = CodewordsPerPage * DataCodewordW,
    localparam int unsigned DescCodewordW = 39
) (
    input logic clk,
    input logic rst_n,

    // Access, one per cycle
    input logic access_en_s1,
    input logic access_data_we_s1,
    input logic access_data_load_s1,
    input logic access_desc_we_s1,
    input logic [RowW-1:0] access_row_s1,
    input logic [RowDataW-1:0] access_data_s1,
    input logic [DescCodewordW-1:0] access_desc_s1,

    // Read tag
    input logic tag_valid_s1,
    input logic tag_chase_s1,
    input logic [1:0] tag_index_s1,
    input page_t tag_page_s1,

    // Decoded read
    output logic read_valid_s5,
    output logic read_chase_s5,
    output logic [1:0] read_index_s5,
    output logic [NumUplinks-1:0] read_lanes_s5,
    output page_t read_page_s5,
    output page_data_t read_data_s5,
    output page_desc_t read_desc_s5,
    output logic [CodewordsPerPage-1:0] read_data_uncorrectable_s5,
    output logic read_data_corrected_s5,
    output logic read_desc_uncorrectable_s5,
    output logic read_desc_corrected_s5
);

  localparam int unsigned DescW = $bits(page_desc_t);

  logic access_en_s2;
  logic access_data_we_s2;
  logic [RowW-1:0] access_row_s2;
  logic [RowDataW-1:0] access_data_s2;
  logic [DescCodewordW-1:0] ram_desc_s2;
  logic tag_valid_s2;
  logic tag_chase_s2;
  logic [1:0] tag_index_s2;
  page_t tag_page_s2;

  logic [RowDataW-1:0] ram_data_s3;
  logic [DescCodewordW-1:0] desc_codeword_s3;
  logic tag_valid_s3;
  logic tag_chase_s3;
  logic [1:0] tag_index_s3;
  page_t tag_page_s3;

  logic tag_valid_s4;
  logic tag_chase_s4;
  logic [1:0] tag_index_s4;
  page_t tag_page_s4;
  logic [RowDataW-1:0] data_codeword_s4;
  logic [DescCodewordW-1:0] desc_codeword_s4;

  page_data_t fixed_data_s4;
  logic [DescW-1:0] fixed_desc_s4;
  logic [CodewordsPerPage-1:0] data_single_s4;
  logic [CodewordsPerPage-1:0] data_double_s4;
  logic desc_single_s4;
  logic desc_double_s4;
  logic [CodewordsPerPage-1:0] data_single_s5;

  // Register the access in front of the data macros. The arbiter and row mux leave no time for
  // the fan-out to 16 macros in the grant cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      access_en_s2 <= 1'b0;
      access_data_we_s2 <= 1'b0;
      tag_valid_s2 <= 1'b0;
    end else begin
      access_en_s2 <= access_en_s1;
      access_data_we_s2 <= access_en_s1 && access_data_we_s1;
      tag_valid_s2 <= tag_valid_s1;
    end
  end

  // Load the write data while the write path asks for this bank, granted or not. The late grant
  // as the enable of every data flop was the bank's longest path, and the data does not change
  // while the request waits.
  always_ff @(posedge clk) begin
    if (access_en_s1) begin
      access_row_s2 <= access_row_s1;
    end
    if (access_data_load_s1) begin
      access_data_s2 <= access_data_s1;
    end
    if (tag_valid_s1) begin
      tag_chase_s2 <= tag_chase_s1;
      tag_index_s2 <= tag_index_s1;
      tag_page_s2  <= tag_page_s1;
    end
  end

  // Read data after the grant
  bw_ram_1p #(
      .DEPTH(RowsPerBank),
      .WIDTH(RowDataW)
  ) u_data_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (access_en_s2),
      .we   (access_data_we_s2),
      .addr (access_row_s2),
      .wdata(access_data_s2),
      .rdata(ram_data_s3)
  );

  // Read the descriptor in the grant cycle and register its word before the decode. Its single
  // macro needs no fan-out stage, and each RAM still sees the accesses in grant order.
  bw_ram_1p #(
      .DEPTH(RowsPerBank),
      .WIDTH(DescCodewordW)
  ) u_desc_ram (
      .clk  (clk),
      .rst_n(rst_n),
      .en   (access_en_s1),
      .we   (access_en_s1 && access_desc_we_s1),
      .addr (access_row_s1),
      .wdata(access_desc_s1),
      .rdata(ram_desc_s2)
  );

  // Carry the read tag alongside the RAM
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid_s3  <= 1'b0;
      tag_valid_s4  <= 1'b0;
      read_valid_s5 <= 1'b0;
      read_lanes_s5 <= '0;
    end else begin
      tag_valid_s3  <= tag_valid_s2;
      tag_valid_s4  <= tag_valid_s3;
      read_valid_s5 <= tag_valid_s4;
      read_lanes_s5 <= (tag_valid_s4 && !tag_chase_s4) ? NumUplinks'(1) << tag_index_s4 : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (tag_valid_s2) begin
      tag_chase_s3 <= tag_chase_s2;
      tag_index_s3 <= tag_index_s2;
      tag_page_s3 <= tag_page_s2;
      desc_codeword_s3 <= ram_desc_s2;
    end
  end

  // Register both macro words before the decode. The data macros drive their outputs late in
  // the cycle, and decoding straight from them missed setup at the slow corner.
  always_ff @(posedge clk) begin
    if (tag_valid_s3) begin
      tag_chase_s4 <= tag_chase_s3;
      tag_index_s4 <= tag_index_s3;
      tag_page_s4 <= tag_page_s3;
      data_codeword_s4 <= ram_data_s3;
      desc_codeword_s4 <= desc_codeword_s3;
    end
  end

  // Correct the hit codewords
  for (genvar codeword = 0; codeword < CodewordsPerPage; codeword++) begin : g_data_dec
    bw_secded64_dec u_dec (
        .codeword_in (data_codeword_s4[codeword*DataCodewordW+:DataCodewordW]),
        .data_out    (fixed_data_s4[codeword*64+:64]),
        .single_error(data_single_s4[codeword]),
        .double_error(data_double_s4[codeword]),
        .syndrome    ()
    );
  end

  // Correct the page descriptor
  bw_secded32_dec u_desc_dec (
      .codeword_in (desc_codeword_s4),
      .data_out    (fixed_desc_s4),
      .single_error(desc_single_s4),
      .double_error(desc_double_s4),
      .syndrome    ()
  );

  // Register the decoded read. The corrected flags are registered per codeword and joined after
  // the flop, because the join behind the decoders was the bank's longest path.
  always_ff @(posedge clk) begin
    if (tag_valid_s4) begin
      read_chase_s5 <= tag_chase_s4;
      read_index_s5 <= tag_index_s4;
      read_page_s5 <= tag_page_s4;
      read_data_s5 <= fixed_data_s4;
      read_desc_s5 <= page_desc_t'(fixed_desc_s4);
      read_data_uncorrectable_s5 <= data_double_s4;
      data_single_s5 <= data_single_s4;
      read_desc_uncorrectable_s5 <= desc_double_s4;
      read_desc_corrected_s5 <= desc_single_s4;
    end
  end

  assign read_data_corrected_s5 = |data_single_s5;

endmodule
