// Page buffer bank checker

module bw_buffer_mgr_bank_sva
  import bw_pkg::*;
#(
    localparam int unsigned CodewordsPerPage = HitsPerPage / 2,
    localparam int unsigned DataCodewordW = 72,
    localparam int unsigned RowDataW = CodewordsPerPage * DataCodewordW,
    localparam int unsigned DescCodewordW = 39
) (
    input logic clk,
    input logic rst_n,

    input logic access_en_s1,
    input logic access_data_we_s1,
    input logic access_data_load_s1,
    input logic access_desc_we_s1,
    input logic [RowW-1:0] access_row_s1,
    input logic [RowDataW-1:0] access_data_s1,
    input logic [DescCodewordW-1:0] access_desc_s1,
    input logic tag_valid_s1,
    input logic tag_chase_s1,
    input logic [1:0] tag_index_s1,
    input page_t tag_page_s1,

    input logic read_valid_s5,
    input logic read_chase_s5,
    input logic [1:0] read_index_s5,
    input page_t read_page_s5,
    input page_data_t read_data_s5,
    input page_desc_t read_desc_s5,
    input logic [CodewordsPerPage-1:0] read_data_uncorrectable_s5,
    input logic read_data_corrected_s5,
    input logic read_desc_uncorrectable_s5,
    input logic read_desc_corrected_s5
);

  localparam int unsigned ReadStages = 4;

  // Rows as written, never reset, because the RAM keeps them across a core reset
  page_data_t data_written_q[RowsPerBank];
  logic [31:0] desc_written_q[RowsPerBank];
  bit data_known_q[RowsPerBank];
  bit desc_known_q[RowsPerBank];

  page_data_t data_written;
  logic data_known_s1;
  logic desc_known_s1;
  page_data_t data_expected_s1;
  logic [31:0] desc_expected_s1;
  logic data_error_s5;
  logic desc_error_s5;

  always_comb begin
    for (int codeword = 0; codeword < CodewordsPerPage; codeword++) begin
      data_written[codeword*64+:64] = access_data_s1[codeword*DataCodewordW+:64];
    end
  end

  always_ff @(posedge clk) begin
    if (access_en_s1 && access_data_we_s1) begin
      data_written_q[access_row_s1] <= data_written;
      data_known_q[access_row_s1]   <= 1'b1;
    end
    if (access_en_s1 && access_desc_we_s1) begin
      desc_written_q[access_row_s1] <= access_desc_s1[31:0];
      desc_known_q[access_row_s1]   <= 1'b1;
    end
  end

  // The write data register loads in every cycle that writes the macros
  a_data_loaded_on_write :
  assert property (@(posedge clk) disable iff (!rst_n)
                   access_en_s1 && access_data_we_s1 |-> access_data_load_s1)
  else bw_sva_pkg::fail($sformatf("%m"));

  assign data_known_s1 = tag_valid_s1 && data_known_q[access_row_s1];
  assign desc_known_s1 = tag_valid_s1 && desc_known_q[access_row_s1];
  assign data_expected_s1 = data_written_q[access_row_s1];
  assign desc_expected_s1 = desc_written_q[access_row_s1];
  assign data_error_s5 = read_data_corrected_s5 || read_data_uncorrectable_s5 != '0;
  assign desc_error_s5 = read_desc_corrected_s5 || read_desc_uncorrectable_s5;

  // Every read passes the output register and the decode stage and returns after four cycles
  a_read_returns :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tag_valid_s1 |-> ##ReadStages read_valid_s5 &&
                   read_chase_s5 == $past(
      tag_chase_s1, ReadStages
  ) && read_index_s5 == $past(
      tag_index_s1, ReadStages
  ) && read_page_s5 == $past(
      tag_page_s1, ReadStages
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_no_stray_read :
  assert property (@(posedge clk) disable iff (!rst_n) read_valid_s5 |-> $past(
      tag_valid_s1, ReadStages
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

  // A read with no error reported returns what was written
  a_data_as_written :
  assert property (@(posedge clk) disable iff (!rst_n)
                   data_known_s1 |-> ##ReadStages data_error_s5 ||
                   read_data_s5 == $past(
      data_expected_s1, ReadStages
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_desc_as_written :
  assert property (@(posedge clk) disable iff (!rst_n)
                   desc_known_s1 |-> ##ReadStages desc_error_s5 ||
                   32'(read_desc_s5) == $past(
      desc_expected_s1, ReadStages
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_buffer_mgr_bank bw_buffer_mgr_bank_sva u_bw_buffer_mgr_bank_sva (
    .clk                       (clk),
    .rst_n                     (rst_n),
    .access_en_s1              (access_en_s1),
    .access_data_we_s1         (access_data_we_s1),
    .access_data_load_s1       (access_data_load_s1),
    .access_desc_we_s1         (access_desc_we_s1),
    .access_row_s1             (access_row_s1),
    .access_data_s1            (access_data_s1),
    .access_desc_s1            (access_desc_s1),
    .tag_valid_s1              (tag_valid_s1),
    .tag_chase_s1              (tag_chase_s1),
    .tag_index_s1              (tag_index_s1),
    .tag_page_s1               (tag_page_s1),
    .read_valid_s5             (read_valid_s5),
    .read_chase_s5             (read_chase_s5),
    .read_index_s5             (read_index_s5),
    .read_page_s5              (read_page_s5),
    .read_data_s5              (read_data_s5),
    .read_desc_s5              (read_desc_s5),
    .read_data_uncorrectable_s5(read_data_uncorrectable_s5),
    .read_data_corrected_s5    (read_data_corrected_s5),
    .read_desc_uncorrectable_s5(read_desc_uncorrectable_s5),
    .read_desc_corrected_s5    (read_desc_corrected_s5)
);
