// Formatter beat and CRC stages

module bw_formatter_emit
  import bw_pkg::*;
#(
    parameter int unsigned BlockCountW = 8
) (
    input logic clk,
    input logic rst_n,

    // Record
    input logic fmt_emit_start,
    input logic fmt_emit_end,
    input rec_t fmt_emit_rec,
    input rec_flags_t fmt_emit_flags,
    input logic [31:0] fmt_emit_hit_items,
    input logic [BlockCountW-1:0] fmt_emit_blocks,

    // Block jobs
    input logic walk_emit_block_valid,
    input link_t walk_emit_block_link,
    input logic [ChainHitsW-1:0] walk_emit_block_hits,
    input logic walk_emit_block_desc_bad,
    output logic emit_walk_block_pop,
    input logic walk_emit_chains_taken,

    // Page buffer head
    input logic fmt_emit_page_valid,
    input page_data_t fmt_emit_page_data,
    input logic fmt_emit_page_chain_end,
    output logic emit_fmt_page_pop,
    output link_t emit_fmt_block_link,

    // Beats to the uplink
    output logic fmt_us_tvalid,
    output logic [BeatW-1:0] fmt_us_tdata,
    output logic fmt_us_tlast,
    input logic us_fmt_tready
);

  localparam int unsigned ItemW = 32;
  localparam int unsigned PairW = 3;
  localparam int unsigned HeaderBeatW = 2;
  localparam logic [ItemW-1:0] PadItem = {RecCodePad, 28'h000_0000};
  localparam logic [31:0] CrcInit = 32'hFFFF_FFFF;

  typedef enum logic [2:0] {
    EMIT_IDLE,
    EMIT_HEADER,
    EMIT_BLOCKS,
    EMIT_LAST,
    EMIT_DRAIN
  } emit_state_e;

  // Beat on its way to the CRC stage
  typedef struct packed {
    logic [BeatW-1:0] data;
    logic first;
    logic last;
  } beat_t;

  logic unused_rec_slot;

  // Beat generator
  emit_state_e emit_state_q;
  logic [HeaderBeatW-1:0] emit_header_beat_q;
  logic blk_active_q;
  logic [ItemW-1:0] blk_carry_q;
  logic [ChainHitsW-1:0] blk_remaining_q;
  logic [PairW-1:0] blk_pair_q;
  logic blk_fill_q;
  link_t blk_link_q;
  logic blk_start;
  logic [ItemW-1:0] blk_carry;
  logic [ChainHitsW-1:0] blk_remaining;
  logic [PairW-1:0] blk_pair;
  logic blk_fill;
  link_t blk_link;
  logic blk_needs_page;
  logic blk_continues;
  logic [ItemW-1:0] blk_page_even;
  logic [ItemW-1:0] blk_page_odd;
  logic [ItemW-1:0] blk_high_item;
  logic [ChainHitsW-1:0] blk_remaining_next;
  logic blk_fire;
  logic blk_all_done;
  logic page_pop;
  logic header_fire;
  logic trailer_fire;
  logic last_fire;
  logic [BeatW-1:0] header_beat;
  logic [ItemW-1:0] ctrl_item;
  logic [2**LinkW-1:0] dead_mask_padded;

  // Output pipeline
  beat_t beat_s1_in;
  logic beat_s1_load;
  logic beat_valid_s1;
  beat_t beat_s1;
  logic s1_ready;
  logic s2_load;
  logic s1_to_s2;
  logic beat_valid_s2;
  logic [BeatW-1:0] beat_data_s2;
  logic beat_last_s2;
  logic [31:0] crc_q;
  logic [31:0] crc_beat_in;
  logic [31:0] crc_after_beat;
  logic [31:0] crc_after_t2;

  assign unused_rec_slot = ^{fmt_emit_rec.slot, fmt_emit_rec.slot_count, fmt_emit_rec.is_event,
                             fmt_emit_rec.trigger_before};

  // Header beats
  always_comb begin
    unique case (emit_header_beat_q)
      2'd0: begin
        header_beat = {
          fmt_emit_rec.slice_id, RecCodeHeader, 4'h0, RecFormatVersion, fmt_emit_rec.epoch
        };
      end
      2'd1: header_beat = {16'h0000, fmt_emit_rec.start[TimeW-1:32], fmt_emit_rec.start[31:0]};
      2'd2: begin
        header_beat = {
          8'h00,
          fmt_emit_rec.link_mask,
          fmt_emit_rec.mode,
          fmt_emit_rec.uplinks,
          7'h00,
          fmt_emit_rec.ticks,
          fmt_emit_rec.flags
        };
      end
      default: begin
        header_beat = {
          8'h00,
          fmt_emit_rec.dead_mask,
          8'h00,
          fmt_emit_rec.flags.truncated ? link_mask_t'(0) : fmt_emit_rec.chain_mask
        };
      end
    endcase
  end

  // Current block context, taken from the job queue on its first beat
  assign blk_start = !blk_active_q && walk_emit_block_valid;
  assign blk_carry = blk_start ? ctrl_item : blk_carry_q;
  assign blk_remaining = blk_start ? walk_emit_block_hits : blk_remaining_q;
  assign blk_pair = blk_start ? '0 : blk_pair_q;
  assign blk_fill = blk_start ? 1'b0 : blk_fill_q;
  assign blk_link = blk_start ? walk_emit_block_link : blk_link_q;

  assign dead_mask_padded = {{(2 ** LinkW - NumLinks) {1'b0}}, fmt_emit_rec.dead_mask};

  assign ctrl_item = {
    RecCodeLink,
    1'b0,
    walk_emit_block_desc_bad,
    1'b0,
    dead_mask_padded[walk_emit_block_link],
    3'b000,
    walk_emit_block_link,
    walk_emit_block_hits
  };

  // A beat holds the carried item and the even slot of the current pair
  assign blk_page_even = fmt_emit_page_data[blk_pair*2*ItemW+:ItemW];
  assign blk_page_odd = fmt_emit_page_data[(blk_pair*2+1)*ItemW+:ItemW];
  assign blk_needs_page = !blk_fill && blk_remaining != '0;
  assign blk_high_item = blk_needs_page ? blk_page_even : PadItem;
  assign blk_continues = blk_remaining > ChainHitsW'(1);
  assign blk_remaining_next = blk_continues ? blk_remaining - ChainHitsW'(2) : '0;
  assign blk_all_done = !blk_active_q && !walk_emit_block_valid && walk_emit_chains_taken;

  assign blk_fire = emit_state_q == EMIT_BLOCKS && s1_ready &&
      (blk_active_q || walk_emit_block_valid) && (!blk_needs_page || fmt_emit_page_valid);
  assign page_pop = blk_fire && blk_needs_page &&
      (blk_pair == PairW'(HitsPerPage / 2 - 1) || blk_remaining <= ChainHitsW'(2));

  assign emit_walk_block_pop = blk_fire && blk_start;
  assign emit_fmt_page_pop = page_pop;
  assign emit_fmt_block_link = blk_link;

  assign header_fire = emit_state_q == EMIT_HEADER && s1_ready;
  assign trailer_fire = emit_state_q == EMIT_BLOCKS && s1_ready && blk_all_done;
  assign last_fire = emit_state_q == EMIT_LAST && s1_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_active_q <= 1'b0;
    end else if (blk_fire) begin
      blk_active_q <= blk_continues;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      blk_carry_q <= '0;
      blk_remaining_q <= '0;
      blk_pair_q <= '0;
      blk_link_q <= '0;
      blk_fill_q <= 1'b0;
    end else if (blk_fire) begin
      blk_carry_q <= blk_fill ? PadItem : blk_page_odd;
      blk_remaining_q <= blk_remaining_next;
      blk_pair_q <= blk_pair + 1'b1;
      blk_link_q <= blk_link;

      // Pad the rest of a chain whose walk stopped early, so the block keeps its length
      blk_fill_q <= blk_fill || (page_pop && fmt_emit_page_chain_end && blk_remaining_next != '0);
    end
  end

  // Step through the record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      emit_state_q <= EMIT_IDLE;
      emit_header_beat_q <= '0;
    end else begin
      unique case (emit_state_q)
        EMIT_IDLE: begin
          if (fmt_emit_start) begin
            emit_state_q <= EMIT_HEADER;
            emit_header_beat_q <= '0;
          end
        end
        EMIT_HEADER: begin
          if (header_fire) begin
            emit_header_beat_q <= emit_header_beat_q + 1'b1;
            if (emit_header_beat_q == 2'd3) begin
              emit_state_q <= EMIT_BLOCKS;
            end
          end
        end
        EMIT_BLOCKS: begin
          if (trailer_fire) begin
            emit_state_q <= EMIT_LAST;
          end
        end
        EMIT_LAST: begin
          if (last_fire) begin
            emit_state_q <= EMIT_DRAIN;
          end
        end
        EMIT_DRAIN: begin
          if (fmt_emit_end) begin
            emit_state_q <= EMIT_IDLE;
          end
        end
        default: emit_state_q <= EMIT_IDLE;
      endcase
    end
  end

  // Beat generator stage
  always_comb begin
    beat_s1_in.first = 1'b0;
    beat_s1_in.last  = 1'b0;
    if (header_fire) begin
      beat_s1_in.data  = header_beat;
      beat_s1_in.first = emit_header_beat_q == '0;
    end else if (blk_fire) begin
      beat_s1_in.data = {blk_high_item, blk_carry};
    end else if (trailer_fire) begin
      beat_s1_in.data = {fmt_emit_hit_items, RecCodeTrailer, 12'h000, 8'h00, fmt_emit_flags};
    end else begin
      beat_s1_in.data = {32'h0000_0000, fmt_emit_rec.epoch, 8'h00, fmt_emit_blocks};
      beat_s1_in.last = 1'b1;
    end
  end

  assign beat_s1_load = header_fire || blk_fire || trailer_fire || last_fire;
  assign s2_load = !beat_valid_s2 || us_fmt_tready;
  assign s1_ready = !beat_valid_s1 || s2_load;
  assign s1_to_s2 = beat_valid_s1 && s2_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s1 <= 1'b0;
    end else if (s1_ready) begin
      beat_valid_s1 <= beat_s1_load;
    end
  end

  always_ff @(posedge clk) begin
    if (beat_s1_load) begin
      beat_s1 <= beat_s1_in;
    end
  end

  // CRC stage
  assign crc_beat_in = beat_s1.first ? CrcInit : crc_q;

  bw_crc32 #(
      .DATA_W(BeatW)
  ) u_crc_beat (
      .crc_in (crc_beat_in),
      .data   (beat_s1.data),
      .crc_out(crc_after_beat)
  );

  bw_crc32 #(
      .DATA_W(ItemW)
  ) u_crc_t2 (
      .crc_in (crc_q),
      .data   (beat_s1.data[ItemW-1:0]),
      .crc_out(crc_after_t2)
  );

  always_ff @(posedge clk) begin
    if (s1_to_s2) begin
      crc_q <= crc_after_beat;
    end
  end

  // Output stage, with the CRC placed in T3
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s2 <= 1'b0;
    end else if (s2_load) begin
      beat_valid_s2 <= beat_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_to_s2) begin
      beat_data_s2 <= beat_s1.last ? {~crc_after_t2, beat_s1.data[ItemW-1:0]} : beat_s1.data;
      beat_last_s2 <= beat_s1.last;
    end
  end

  assign fmt_us_tvalid = beat_valid_s2;
  assign fmt_us_tdata  = beat_data_s2;
  assign fmt_us_tlast  = beat_last_s2;

endmodule
