// Formatter page filter

module bw_formatter_filter
  import bw_pkg::*;
  import bw_formatter_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slice records keep every slot in place
    input logic fmt_filter_keep_all,

    // Page from the lane buffer
    input logic fmt_filter_page_valid,
    input page_data_t fmt_filter_page_data,
    input page_info_t fmt_filter_page_info,
    input logic [HitsPerPage-1:0] fmt_filter_page_keep,
    output logic filter_fmt_page_pop,

    // Kept hits from slot 0
    output logic filter_emit_page_valid,
    output page_data_t filter_emit_page_data,
    output page_hits_t filter_emit_page_kept,
    output page_info_t filter_emit_page_info,
    input logic emit_filter_page_pop
);

  localparam int unsigned TickLsb = PayloadW;
  localparam int unsigned PrefixLevels = $clog2(HitsPerPage);

  // Keep stage
  logic keep_load;
  logic keep_valid_q;
  page_data_t keep_data_q;
  logic [HitsPerPage-1:0] keep_mask_q;
  page_hits_t keep_below_q[HitsPerPage];
  page_hits_t keep_count_q;
  page_info_t keep_info_q;
  page_data_t keep_data;
  logic [HitsPerPage-1:0] keep_mask;
  logic [HitsPerPage-1:0] kept_shifted;
  page_hits_t kept_below[HitsPerPage];
  page_hits_t kept_count;

  // Pack stage with spare entry
  logic pack_load;
  logic pack_free;
  logic pack_valid_q;
  page_data_t pack_data_next_q;
  page_data_t pack_data_held_q;
  logic pack_hold_q;
  page_data_t pack_data_out;
  page_hits_t pack_kept_q;
  page_info_t pack_info_q;
  page_data_t pack_data;
  logic spare_valid_q;
  page_data_t spare_data_q;
  page_hits_t spare_kept_q;
  page_info_t spare_info_q;

  // Take the window test made as the page was stored, and move each tick to the window start
  assign keep_mask = fmt_filter_keep_all ? '1 : fmt_filter_page_keep;

  always_comb begin
    logic [ItemW-1:0] item;
    tick_t tick;
    for (int slot = 0; slot < HitsPerPage; slot++) begin
      item = fmt_filter_page_data[slot*ItemW+:ItemW];
      tick = item[TickLsb+:TickW];
      keep_data[slot*ItemW+:ItemW] = {
        item[ItemW-1], tick - fmt_filter_page_info.window.rebase, item[TickLsb-1:0]
      };
    end
  end

  // Count the kept slots below each slot with a log-depth prefix sum. A running count here
  // became a 16-step ripple in synthesis.
  assign kept_shifted = {keep_mask[HitsPerPage-2:0], 1'b0};

  always_comb begin
    page_hits_t level_in [HitsPerPage];
    page_hits_t level_out[HitsPerPage];
    for (int slot = 0; slot < HitsPerPage; slot++) begin
      level_in[slot] = PageHitsW'(kept_shifted[slot]);
    end
    for (int level = 0; level < PrefixLevels; level++) begin
      for (int slot = 0; slot < HitsPerPage; slot++) begin
        level_out[slot] = level_in[slot];
        if (slot >= (1 << level)) begin
          level_out[slot] = level_in[slot] + level_in[slot-(1<<level)];
        end
      end
      level_in = level_out;
    end
    kept_below = level_in;
  end

  assign kept_count = kept_below[HitsPerPage-1] + PageHitsW'(keep_mask[HitsPerPage-1]);

  // The pack stage takes a page whenever its spare entry is empty, so no load here waits on
  // the beat generator
  assign pack_load = keep_valid_q && !spare_valid_q;
  assign keep_load = fmt_filter_page_valid && (!keep_valid_q || pack_load);
  assign filter_fmt_page_pop = keep_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      keep_valid_q <= 1'b0;
    end else if (keep_load || pack_load) begin
      keep_valid_q <= keep_load;
    end
  end

  always_ff @(posedge clk) begin
    if (keep_load) begin
      keep_data_q  <= keep_data;
      keep_mask_q  <= keep_mask;
      keep_below_q <= kept_below;
      keep_count_q <= kept_count;
      keep_info_q  <= fmt_filter_page_info;
    end
  end

  // Pack the kept slots
  always_comb begin
    pack_data = '0;
    for (int slot = 0; slot < HitsPerPage; slot++) begin
      for (int target = 0; target <= slot; target++) begin
        if (keep_mask_q[slot] && keep_below_q[slot] == PageHitsW'(target)) begin
          pack_data[target*ItemW+:ItemW] = pack_data[target*ItemW+:ItemW] |
              keep_data_q[slot*ItemW+:ItemW];
        end
      end
    end
  end

  // Fill output from spare first
  assign pack_free = !pack_valid_q || emit_filter_page_pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_valid_q <= 1'b0;
    end else if (pack_free) begin
      pack_valid_q <= spare_valid_q || pack_load;
    end
  end

  always_ff @(posedge clk) begin
    if (pack_free) begin
      pack_kept_q <= spare_valid_q ? spare_kept_q : keep_count_q;
      pack_info_q <= spare_valid_q ? spare_info_q : keep_info_q;
    end
  end

  // Keep the page data in two registers, so the late pop selects one of them instead of
  // enabling the whole page. The next page is loaded every cycle, and the held copy keeps the
  // page that was not popped.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_hold_q <= 1'b0;
    end else begin
      pack_hold_q <= !pack_free;
    end
  end

  always_ff @(posedge clk) begin
    pack_data_next_q <= spare_valid_q ? spare_data_q : pack_data;
    pack_data_held_q <= pack_data_out;
  end

  assign pack_data_out = pack_hold_q ? pack_data_held_q : pack_data_next_q;

  // Park a page in the spare
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spare_valid_q <= 1'b0;
    end else begin
      spare_valid_q <= spare_valid_q ? !pack_free : pack_load && !pack_free;
    end
  end

  always_ff @(posedge clk) begin
    if (pack_load && pack_valid_q) begin
      spare_data_q <= pack_data;
      spare_kept_q <= keep_count_q;
      spare_info_q <= keep_info_q;
    end
  end

  assign filter_emit_page_valid = pack_valid_q;
  assign filter_emit_page_data  = pack_data_out;
  assign filter_emit_page_kept  = pack_kept_q;
  assign filter_emit_page_info  = pack_info_q;

endmodule
