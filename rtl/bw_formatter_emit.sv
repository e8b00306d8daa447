// Formatter beat and CRC stages

module bw_formatter_emit
  import bw_pkg::*;
  import bw_formatter_pkg::*;
#(
    parameter int unsigned BlockCountW = 8
) (
    input logic clk,
    input logic rst_n,

    // Current record
    input logic fmt_emit_start,
    input logic fmt_emit_end,
    input rec_t fmt_emit_rec,
    input rec_flags_t fmt_emit_flags,
    input logic [ItemW-1:0] fmt_emit_hit_items,
    input logic [BlockCountW-1:0] fmt_emit_blocks,
    input link_mask_t fmt_emit_uncorrectable_links,
    input link_mask_t fmt_emit_corrected_links,
    input link_mask_t fmt_emit_block_links,
    input link_mask_t fmt_emit_dead_links,
    input logic fmt_emit_totals_settled,

    // Block jobs
    input logic walk_emit_block_valid,
    input block_job_t walk_emit_block,
    output logic emit_walk_block_pop,
    input logic walk_emit_chains_taken,

    // Filtered page
    input logic fmt_emit_page_valid,
    input page_data_t fmt_emit_page_data,
    input page_hits_t fmt_emit_page_kept,
    input page_info_t fmt_emit_page_info,
    output logic emit_fmt_page_pop,

    // Beats to the uplink
    output logic fmt_us_tvalid,
    output logic [BeatW-1:0] fmt_us_tdata,
    output logic fmt_us_tlast,
    input logic us_fmt_tready
);

  localparam int unsigned PairW = $clog2(HitsPerPage / 2);
  localparam int unsigned HeaderBeats = RecHeaderItems / 2;
  localparam int unsigned HeaderBeatW = $clog2(HeaderBeats);
  localparam int unsigned TotalLowW = 8;
  localparam int unsigned CrcW = 32;
  localparam int unsigned LinkPadW = ItemW - NumLinks;
  localparam int unsigned RecCodeW = $bits(RecCodeHeader);
  localparam int unsigned VersionW = $bits(RecFormatVersion);
  localparam int unsigned ModeW = $bits(mode_e);
  localparam int unsigned FlagsW = $bits(rec_flags_t);
  localparam int unsigned UplinkCountW = $clog2(NumUplinks + 1);
  localparam int unsigned VersionPadW = ItemW - RecCodeW - 1 - VersionW - EpochW;
  localparam int unsigned TicksPadW = ItemW - ModeW - UplinkCountW - SliceTicksW - FlagsW;
  localparam int unsigned FlagsPadW = ItemW - RecCodeW - FlagsW;
  localparam int unsigned CtrlPadW = ItemW - RecCodeW - 4 - LinkW - ChainHitsW;
  localparam logic [ItemW-1:0] PadItem = {RecCodePad, (ItemW - RecCodeW)'(0)};
  localparam logic [CrcW-1:0] CrcInit = '1;

  // Hold flag copies, one for each group of beat bits
  localparam int unsigned HoldGroupW = 8;
  localparam int unsigned HoldCopies = BeatW / HoldGroupW;

  typedef enum logic [2:0] {
    EMIT_IDLE,
    EMIT_HEADER,
    EMIT_BLOCKS,
    EMIT_ERRORS,
    EMIT_LINKS,
    EMIT_LAST,
    EMIT_DRAIN
  } emit_state_e;

  // Beat to the CRC stage
  typedef struct packed {
    logic [BeatW-1:0] data;
    logic last;
  } beat_t;

  logic unused_rec_slot;
  logic slice_blocks;
  logic event_blocks;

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
  logic blk_more;
  link_t blk_link;
  logic blk_needs_page;
  logic blk_page_end;
  logic blk_continues;
  logic [ItemW-1:0] blk_page_even;
  logic [ItemW-1:0] blk_page_odd;
  logic [ItemW-1:0] blk_high_item;
  logic [ChainHitsW-1:0] blk_remaining_next;
  logic blk_fire;
  logic blk_take;
  logic ev_take;
  logic blk_all_done;
  logic page_pop;
  logic page_pop_if_ready;
  logic ev_pop_if_ready;
  logic header_fire;
  logic trailer_fire;
  logic errors_fire;
  logic links_fire;
  logic last_fire;
  logic [BeatW-1:0] header_beat;
  logic [ItemW-1:0] ctrl_item;
  logic [2**LinkW-1:0] dead_mask_padded;
  logic [ItemW-1:0] trailer_hit_items;

  // Event blocks, control item last
  logic ev_carry_valid_q;
  logic [ItemW-1:0] ev_carry_q;
  page_hits_t ev_read_q;
  logic ev_pages_done_q;
  logic [ChainHitsW-1:0] ev_kept_q;
  logic ev_page_bad_q;
  logic ev_chain_bad_q;
  logic [ItemW-1:0] ev_total_q;
  logic ev_total_carry_q;
  logic ev_wants_page;
  logic ev_page_job;
  logic ev_job_done;
  page_hits_t ev_avail;
  logic ev_take_one;
  logic ev_take_two;
  logic ev_to_carry;
  logic ev_page_beat;
  logic ev_ctrl_beat;
  logic ev_page_step;
  logic ev_job_step;
  logic ev_fire;
  logic ev_page_pop;
  page_hits_t ev_read_next;
  logic ev_page_spent;
  page_data_t ev_page_data_next;
  logic [ItemW-1:0] ev_first_item;
  logic [ItemW-1:0] ev_second_item;
  logic [ItemW-1:0] ev_ctrl_item;
  logic [BeatW-1:0] ev_beat;
  logic ev_all_done;

  // Output pipeline
  beat_t beat_s1_in;
  logic beat_s1_load;
  logic blk_beat;
  logic beat_valid_s1;
  beat_t beat_next_s1;
  beat_t beat_held_s1;
  (* keep *) logic [HoldCopies:0] beat_hold_s1;
  logic [HoldCopies-1:0] beat_last_group_s1;
  beat_t beat_s1;
  logic s1_ready;
  logic s2_load;
  logic s1_to_s2;
  logic beat_valid_s2;
  logic [BeatW-1:0] beat_data_s2;
  logic beat_last_s2;
  logic [CrcW-1:0] crc_q;
  logic [CrcW-1:0] crc_next;
  logic [CrcW-1:0] crc_after_beat;
  logic [CrcW-1:0] crc_after_t6;

  assign unused_rec_slot = ^{
    fmt_emit_rec.early,
    fmt_emit_rec.slot,
    fmt_emit_rec.slot_count,
    fmt_emit_page_info.hits,
    fmt_emit_page_info.window
  };

  assign event_blocks = emit_state_q == EMIT_BLOCKS && fmt_emit_rec.is_event;
  assign slice_blocks = emit_state_q == EMIT_BLOCKS && !fmt_emit_rec.is_event;

  // Header beats
  always_comb begin
    unique case (emit_header_beat_q)
      HeaderBeatW'(0): begin
        header_beat = {
          fmt_emit_rec.slice_id,
          RecCodeHeader,
          VersionPadW'(0),
          fmt_emit_rec.is_event,
          RecFormatVersion,
          fmt_emit_rec.epoch
        };
      end
      HeaderBeatW'(1): begin
        header_beat = {
          (2 * ItemW - TriggerTicksW - TimeW)'(0),
          fmt_emit_rec.is_event ? fmt_emit_rec.trigger_before : trigger_ticks_t'(0),
          fmt_emit_rec.start
        };
      end
      HeaderBeatW'(2): begin
        header_beat = {
          LinkPadW'(0),
          fmt_emit_rec.link_mask,
          fmt_emit_rec.mode,
          fmt_emit_rec.uplinks,
          TicksPadW'(0),
          fmt_emit_rec.ticks,
          fmt_emit_rec.flags
        };
      end
      // Links with a block and dead links go in the trailer of a slice record
      default: begin
        header_beat = {
          LinkPadW'(0),
          fmt_emit_rec.is_event ? fmt_emit_rec.dead_mask : link_mask_t'(0),
          LinkPadW'(0),
          fmt_emit_rec.is_event ? fmt_emit_rec.chain_mask : link_mask_t'(0)
        };
      end
    endcase
  end

  // Current block context. The selects read the open flag alone, because a block beat with no
  // block open always starts the queued job, and the job's valid comes too late for these muxes.
  assign blk_start = !blk_active_q;
  assign blk_carry = blk_start ? ctrl_item : blk_carry_q;
  assign blk_remaining = blk_start ? walk_emit_block.hits : blk_remaining_q;
  assign blk_pair = blk_start ? '0 : blk_pair_q;
  assign blk_fill = blk_start ? 1'b0 : blk_fill_q;
  assign blk_link = blk_start ? walk_emit_block.link : blk_link_q;

  assign dead_mask_padded = {{(2 ** LinkW - NumLinks) {1'b0}}, fmt_emit_rec.dead_mask};

  // A slice block leaves before its pages are read and may leave before close, so its error
  // and dead bits stay clear
  assign ctrl_item = {
    RecCodeLink, 1'b0, 1'b0, 1'b0, 1'b0, CtrlPadW'(0), walk_emit_block.link, walk_emit_block.hits
  };

  // A beat holds the carried item and the even slot of the current pair
  assign blk_page_even = fmt_emit_page_data[blk_pair*2*ItemW+:ItemW];
  assign blk_page_odd = fmt_emit_page_data[(blk_pair*2+1)*ItemW+:ItemW];

  // Judge a new job's page from its own flag and hit count, and an open block's from the held
  // counts. A job's first pair cannot end a page, because a page holds more than two hits.
  assign blk_needs_page = blk_start ? walk_emit_block.has_pages :
      !blk_fill_q && blk_remaining_q != '0;
  assign blk_page_end = blk_start ? walk_emit_block.hits <= ChainHitsW'(2) :
      blk_pair_q == PairW'(HitsPerPage / 2 - 1) || blk_remaining_q <= ChainHitsW'(2);

  assign blk_high_item = blk_needs_page ? blk_page_even : PadItem;
  assign blk_continues = blk_remaining > ChainHitsW'(1);

  // Judge whether hits remain after this pair on each side of the start select, so the pad flag
  // does not wait for the select, the subtract and its zero test
  assign blk_more = blk_start ? walk_emit_block.hits > ChainHitsW'(2) :
      blk_remaining_q > ChainHitsW'(2);
  assign blk_remaining_next = blk_continues ? blk_remaining - ChainHitsW'(2) : '0;
  assign blk_all_done = !blk_active_q && !walk_emit_block_valid && walk_emit_chains_taken;

  assign blk_fire = slice_blocks && s1_ready &&
      (blk_active_q || walk_emit_block_valid) && (!blk_needs_page || fmt_emit_page_valid);
  assign page_pop = blk_fire && blk_needs_page && blk_page_end;

  // Form the job pop apart from the block fire, with the job's valid last. The fire enables the
  // wide block registers, and the pop reaches the walker's queue head.
  assign blk_take = slice_blocks && s1_ready && blk_start &&
      (!walk_emit_block.has_pages || fmt_emit_page_valid);
  assign ev_take = event_blocks && !ev_page_job && (!ev_ctrl_beat || s1_ready);
  assign emit_walk_block_pop = walk_emit_block_valid && (blk_take || ev_take);

  // Form the page pop with the output stage's ready last, because that ready comes late and the
  // pop enables the filter's wide output registers
  assign page_pop_if_ready = slice_blocks && (blk_active_q || walk_emit_block_valid) &&
      blk_needs_page && fmt_emit_page_valid && blk_page_end;
  assign ev_pop_if_ready = event_blocks && ev_wants_page && fmt_emit_page_valid && ev_page_spent;
  assign emit_fmt_page_pop = (s1_ready && (page_pop_if_ready || ev_pop_if_ready)) ||
      (ev_pop_if_ready && !ev_page_beat);

  assign header_fire = emit_state_q == EMIT_HEADER && s1_ready;
  assign trailer_fire = emit_state_q == EMIT_BLOCKS && s1_ready && fmt_emit_totals_settled &&
      (fmt_emit_rec.is_event ? ev_all_done : blk_all_done);
  assign errors_fire = emit_state_q == EMIT_ERRORS && s1_ready;
  assign links_fire = emit_state_q == EMIT_LINKS && s1_ready;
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
      blk_fill_q <= blk_fill ||
          (page_pop && fmt_emit_page_info.chain_end && blk_more);
    end
  end

  // Take kept hits from the page two at a time, or one beside the carried item. The beat select
  // reads the job without its valid, as the slice blocks do.
  assign ev_page_job = walk_emit_block.has_pages && !ev_pages_done_q;
  assign ev_wants_page = walk_emit_block_valid && ev_page_job;
  assign ev_job_done = !ev_wants_page;
  assign ev_avail = fmt_emit_page_kept - ev_read_q;
  assign ev_take_one = ev_carry_valid_q ? ev_avail != '0 : ev_avail == page_hits_t'(1);
  assign ev_take_two = !ev_carry_valid_q && ev_avail > page_hits_t'(1);
  assign ev_to_carry = !ev_carry_valid_q && ev_avail == page_hits_t'(1);
  assign ev_page_beat = ev_take_two || (ev_carry_valid_q && ev_take_one);
  assign ev_read_next = ev_read_q + (ev_take_two ? page_hits_t'(2) : page_hits_t'(ev_take_one));

  // A page with nothing left to send goes in one cycle
  assign ev_page_step = event_blocks && ev_wants_page && fmt_emit_page_valid &&
      (!ev_page_beat || s1_ready);
  assign ev_page_spent = ev_carry_valid_q ? ev_avail <= page_hits_t'(1) :
      ev_avail <= page_hits_t'(2);
  assign ev_page_pop = ev_page_step && ev_page_spent;

  // Close the event link block
  assign ev_ctrl_beat = walk_emit_block.link_last;
  assign ev_job_step = event_blocks && walk_emit_block_valid && ev_job_done &&
      (!ev_ctrl_beat || s1_ready);
  assign ev_fire = (ev_page_step && ev_page_beat) || (ev_job_step && ev_ctrl_beat);
  assign ev_all_done = !walk_emit_block_valid && walk_emit_chains_taken;

  // Index the second item in a copy of the page moved down one item, so no add sits in front
  // of the select
  assign ev_page_data_next = fmt_emit_page_data >> ItemW;
  assign ev_first_item = fmt_emit_page_data[ev_read_q[PageHitsW-2:0]*ItemW+:ItemW];
  assign ev_second_item = ev_page_data_next[ev_read_q[PageHitsW-2:0]*ItemW+:ItemW];

  assign ev_ctrl_item = {
    RecCodeLink,
    1'b0,
    ev_chain_bad_q || walk_emit_block.desc_bad,
    ev_page_bad_q,
    dead_mask_padded[walk_emit_block.link],
    CtrlPadW'(0),
    walk_emit_block.link,
    ev_kept_q
  };

  always_comb begin
    if (!ev_page_job) begin
      ev_beat = ev_carry_valid_q ? {ev_ctrl_item, ev_carry_q} : {PadItem, ev_ctrl_item};
    end else if (ev_carry_valid_q) begin
      ev_beat = {ev_first_item, ev_carry_q};
    end else begin
      ev_beat = {ev_second_item, ev_first_item};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_carry_valid_q <= 1'b0;
      ev_carry_q <= '0;
      ev_read_q <= '0;
      ev_pages_done_q <= 1'b0;
    end else if (fmt_emit_start) begin
      ev_carry_valid_q <= 1'b0;
      ev_read_q <= '0;
      ev_pages_done_q <= 1'b0;
    end else if (ev_page_step) begin
      ev_carry_valid_q <= ev_to_carry || (ev_carry_valid_q && !ev_take_one);
      if (ev_to_carry) begin
        ev_carry_q <= ev_first_item;
      end
      ev_read_q <= ev_page_pop ? page_hits_t'(0) : ev_read_next;
      if (ev_page_pop && fmt_emit_page_info.chain_last) begin
        ev_pages_done_q <= 1'b1;
      end
    end else if (ev_job_step) begin
      if (ev_ctrl_beat) begin
        ev_carry_valid_q <= 1'b0;
      end
      ev_pages_done_q <= 1'b0;
    end
  end

  // Count hits and errors
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_kept_q <= '0;
      ev_page_bad_q <= 1'b0;
      ev_chain_bad_q <= 1'b0;
    end else if (fmt_emit_start) begin
      ev_kept_q <= '0;
      ev_page_bad_q <= 1'b0;
      ev_chain_bad_q <= 1'b0;
    end else if (ev_page_pop) begin
      ev_kept_q <= ev_kept_q + ChainHitsW'(fmt_emit_page_kept);
      if (fmt_emit_page_info.data_bad || fmt_emit_page_info.desc_bad) begin
        ev_page_bad_q <= 1'b1;
      end
    end else if (ev_job_step) begin
      if (ev_ctrl_beat) begin
        ev_kept_q <= '0;
        ev_page_bad_q <= 1'b0;
        ev_chain_bad_q <= 1'b0;
      end else if (walk_emit_block.desc_bad) begin
        ev_chain_bad_q <= 1'b1;
      end
    end
  end

  // Add the carry out of the record count's low byte a cycle later. The trailer reads the count
  // two cycles after the last page at the earliest, so the carry has landed by then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_total_q <= '0;
      ev_total_carry_q <= 1'b0;
    end else if (fmt_emit_start) begin
      ev_total_q <= '0;
      ev_total_carry_q <= 1'b0;
    end else begin
      ev_total_carry_q <= 1'b0;
      if (ev_page_pop) begin
        {ev_total_carry_q, ev_total_q[TotalLowW-1:0]} <=
            ev_total_q[TotalLowW-1:0] + (TotalLowW + 1)'(fmt_emit_page_kept);
      end
      if (ev_total_carry_q) begin
        ev_total_q[ItemW-1:TotalLowW] <= ev_total_q[ItemW-1:TotalLowW] + 1'b1;
      end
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
            if (emit_header_beat_q == HeaderBeatW'(HeaderBeats - 1)) begin
              emit_state_q <= EMIT_BLOCKS;
            end
          end
        end
        EMIT_BLOCKS: begin
          if (trailer_fire) begin
            emit_state_q <= EMIT_ERRORS;
          end
        end
        EMIT_ERRORS: begin
          if (errors_fire) begin
            emit_state_q <= EMIT_LINKS;
          end
        end
        EMIT_LINKS: begin
          if (links_fire) begin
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

  // Beat generator stage. The beat is chosen by state and the job queue alone, because the
  // fire conditions that decide whether it is taken are too slow for the select.
  assign blk_beat = fmt_emit_rec.is_event ? walk_emit_block_valid :
      blk_active_q || walk_emit_block_valid;

  always_comb begin
    beat_s1_in.last = 1'b0;
    case (emit_state_q)
      EMIT_HEADER: begin
        beat_s1_in.data = header_beat;
      end
      EMIT_BLOCKS: begin
        if (!blk_beat) begin
          beat_s1_in.data = {trailer_hit_items, RecCodeTrailer, FlagsPadW'(0), fmt_emit_flags};
        end else if (fmt_emit_rec.is_event) begin
          beat_s1_in.data = ev_beat;
        end else begin
          beat_s1_in.data = {blk_high_item, blk_carry};
        end
      end
      EMIT_ERRORS: begin
        beat_s1_in.data = {
          LinkPadW'(0), fmt_emit_corrected_links, LinkPadW'(0), fmt_emit_uncorrectable_links
        };
      end
      EMIT_LINKS: begin
        beat_s1_in.data = {LinkPadW'(0), fmt_emit_dead_links, LinkPadW'(0), fmt_emit_block_links};
      end
      default: begin
        beat_s1_in.data = {
          ItemW'(0), fmt_emit_rec.epoch, (ItemW - EpochW - BlockCountW)'(0), fmt_emit_blocks
        };
        beat_s1_in.last = 1'b1;
      end
    endcase
  end

  assign trailer_hit_items = fmt_emit_rec.is_event ? ev_total_q : fmt_emit_hit_items;
  assign beat_s1_load = header_fire || blk_fire || ev_fire || trailer_fire || errors_fire ||
      links_fire || last_fire;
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

  // Keep the beat in two registers, so the late ready selects one of them instead of enabling
  // the wide beat logic. The next beat is loaded every cycle and its valid tells whether it
  // counts, and the held copy keeps the beat of a stalled stage. The hold flag has one copy per
  // eight data bits and one for the last flag, and the copies carry keep, because synthesis
  // otherwise merges equal registers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_hold_s1 <= '0;
    end else begin
      beat_hold_s1 <= {(HoldCopies + 1) {!s1_ready}};
    end
  end

  always_ff @(posedge clk) begin
    beat_next_s1 <= beat_s1_in;
    beat_held_s1 <= beat_s1;
  end

  // Select each group from its own copy
  always_comb begin
    for (int group = 0; group < HoldCopies; group++) begin
      beat_s1.data[group*HoldGroupW+:HoldGroupW] = beat_hold_s1[group] ?
          beat_held_s1.data[group*HoldGroupW+:HoldGroupW] :
          beat_next_s1.data[group*HoldGroupW+:HoldGroupW];
      beat_last_group_s1[group] = beat_hold_s1[group] ? beat_held_s1.last : beat_next_s1.last;
    end
    beat_s1.last = beat_hold_s1[HoldCopies] ? beat_held_s1.last : beat_next_s1.last;
  end

  // CRC stage
  bw_crc32 #(
      .DATA_W(BeatW)
  ) u_crc_beat (
      .crc_in (crc_q),
      .data   (beat_s1.data),
      .crc_out(crc_after_beat)
  );

  bw_crc32 #(
      .DATA_W(ItemW)
  ) u_crc_t6 (
      .crc_in (crc_q),
      .data   (beat_s1.data[ItemW-1:0]),
      .crc_out(crc_after_t6)
  );

  // Restart the CRC after a record's last beat, so no select sits in front of the XOR tree
  assign crc_next = beat_s1.last ? CrcInit : crc_after_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= CrcInit;
    end else if (s1_to_s2) begin
      crc_q <= crc_next;
    end
  end

  // Output stage, CRC in T7
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_s2 <= 1'b0;
    end else if (s2_load) begin
      beat_valid_s2 <= beat_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_to_s2) begin
      for (int group = 0; group < HoldCopies; group++) begin
        if (group * HoldGroupW >= ItemW && beat_last_group_s1[group]) begin
          beat_data_s2[group*HoldGroupW+:HoldGroupW] <=
              ~crc_after_t6[group*HoldGroupW-ItemW+:HoldGroupW];
        end else begin
          beat_data_s2[group*HoldGroupW+:HoldGroupW] <=
              beat_s1.data[group*HoldGroupW+:HoldGroupW];
        end
      end
      beat_last_s2 <= beat_s1.last;
    end
  end

  assign fmt_us_tvalid = beat_valid_s2;
  assign fmt_us_tdata  = beat_data_s2;
  assign fmt_us_tlast  = beat_last_s2;

endmodule
