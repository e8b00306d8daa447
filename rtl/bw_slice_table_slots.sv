// Slice table slots, dispatch and release

module bw_slice_table_slots
  import bw_pkg::*;
  import bw_slice_table_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Run start
    input slice_id_t st_slots_first_id,
    input logic st_slots_start,
    input logic st_slots_running,

    // Open of the next slice
    input slot_mask_t st_slots_open_hit,
    input slot_mask_t st_slots_open_state_hit,
    input slice_id_t st_slots_next_id,
    input tick_time_t st_slots_next_start,
    input epoch_t st_slots_next_epoch,
    input cfg_set_t st_slots_next_set,
    input logic st_slots_open_truncated,

    // Close of the oldest slice
    input logic st_slots_close_fire,
    input slot_t st_slots_oldest_slot,
    input logic st_slots_close_by_depth,
    input logic st_slots_close_by_stop,
    input logic st_slots_close_by_force,
    input logic st_slots_close_take,
    input slot_t st_slots_close_slot,
    input link_mask_t wm_st_dead_mask,

    // An open on its way to the router
    input logic st_slots_open_pending,

    // Close forecast of the dispatch candidate
    input logic wm_st_forecast_valid,
    input slice_id_t wm_st_forecast_id,
    input forecast_t wm_st_forecast,

    // Chain, truncation and flush reports
    input logic pa_st_chain_valid,
    input slot_t pa_st_chain_slot,
    input link_t pa_st_chain_link,
    input logic pa_st_trunc_valid,
    input slot_t pa_st_trunc_slot,
    input logic bm_st_flush_valid,
    input slot_t bm_st_flush_slot,
    input logic [1:0] pa_st_page_valid,
    input slot_t [1:0] pa_st_page_slot,
    input logic bm_chain_final_valid,
    input chain_final_t bm_chain_final,

    // Record dispatch
    input logic trig_st_ev_valid,
    input rec_t trig_st_ev,
    output logic st_trig_ev_ready,
    output logic st_us_rec_valid,
    output rec_t st_us_rec,
    input logic us_st_rec_ready,
    input logic [NumUplinks-1:0] fmt_st_done_valid,
    input lane_done_t [NumUplinks-1:0] fmt_st_done,
    output logic slots_st_cand_valid,
    output slice_id_t slots_st_dispatch_id,
    output depth_t slots_st_dispatch_low,
    output slot_info_t slots_st_cand_info,

    // Slice complete, for records handed over before close
    output logic st_fmt_done_valid,
    output slice_done_t st_fmt_done,

    // Slice release
    input logic st_slots_hold_done,
    input slot_mask_t st_slots_latency_pending,
    output logic st_bm_rel_valid,
    output release_req_t st_bm_rel,
    input logic bm_st_rel_ready,
    input logic bm_st_rel_done_valid,
    input slot_t bm_st_rel_done_slot,
    output logic slots_st_rel_load,
    output slice_id_t slots_st_release_id,
    output slot_mask_t slots_st_release_onehot,

    // Slot contents
    output slot_state_e [NumSlots-1:0] slots_st_state,
    output slot_info_t [NumSlots-1:0] slots_st_info,
    output rec_flags_t [NumSlots-1:0] slots_st_flags,
    output link_mask_t [NumSlots-1:0] slots_st_chain_mask,
    output link_mask_t [NumSlots-1:0] slots_st_dead_mask,
    output slot_mask_t slots_st_busy
);

  // Slot array
  slot_state_e slot_state_q[NumSlots];
  slot_info_t slot_info_q[NumSlots];
  rec_flags_t slot_flags_q[NumSlots];
  link_mask_t slot_chain_mask_q[NumSlots];
  link_mask_t slot_poison_mask_q[NumSlots];
  link_mask_t slot_dead_mask_q[NumSlots];
  logic [ReadersW-1:0] slot_readers_q[NumSlots];
  page_count_t slot_pages_q[NumSlots];
  link_mask_t slot_final_mask_q[NumSlots];
  logic slot_closing_q[NumSlots];
  logic slot_early_q[NumSlots];
  logic slot_handed_q[NumSlots];
  logic [1:0] page_count[NumSlots];

  // Dispatch state
  slice_id_t dispatch_id_q;
  (* keep *) depth_t dispatch_low_q;
  slot_t dispatch_slot;
  slot_mask_t dispatch_onehot_q;
  logic dispatch_move;
  slot_info_t cand_info_q;
  logic cand_fresh_q;
  slot_mask_t slot_complete;
  slot_mask_t slot_candidate;
  page_count_t dispatch_pages;
  link_mask_t dispatch_chain_mask;
  link_mask_t dispatch_final_mask;
  link_mask_t dispatch_dead_mask;
  rec_flags_t dispatch_flags;
  logic dispatch_complete;
  logic rec_valid_q;
  logic rec_valid_d;
  (* keep *) logic rec_valid_port_q;
  rec_t rec_q;
  (* keep *) slot_t rec_slot_port_q;
  rec_t rec_slice;
  logic rec_load;
  logic rec_take;
  logic slice_ready;
  logic slice_skip;
  logic event_turn_q;
  logic event_turn_d;
  logic event_ready_q;
  logic event_load;

  // Early dispatch
  logic cand_open;
  page_count_t cand_pages_q;
  slice_id_t cand_pages_id_q;
  forecast_t emit_cycles_q;
  slice_id_t emit_id_q;
  logic early_ok;
  logic slice_offer;
  logic early_load;
  link_mask_t load_final;
  link_mask_t rec_final;
  logic rec_early_take;
  logic rec_complete;
  logic trig_older_q;

  // Reader counts raised by last cycle's loads, and lowered by last cycle's lane completions
  slot_mask_t reader_add;
  slot_mask_t reader_add_q;
  link_mask_t [NumUplinks-1:0] lane_poison_q;

  // Done events
  logic done_fire;
  logic done_valid_q;
  slice_done_t done_q;

  // Release state
  slice_id_t release_id_q;
  slot_mask_t release_onehot_q;
  slot_t release_slot;
  logic release_dispatched;
  logic release_unread;
  logic release_streaming;
  link_mask_t release_chain_mask;
  link_mask_t release_poison_mask;
  logic rel_valid_q;
  release_req_t rel_q;
  logic rel_load;
  logic rel_take;

  // Per-slot events, one-hot
  slot_mask_t open_hit;
  slot_mask_t close_decide_hit;
  slot_mask_t close_take_hit;
  slot_mask_t flush_hit;
  slot_mask_t chain_hit;
  slot_mask_t trunc_hit;
  slot_mask_t dispatch_hit;
  slot_mask_t event_hit;
  slot_mask_t release_hit;
  slot_mask_t release_done_hit;
  slot_mask_t final_hit;
  slot_mask_t early_hit;
  slot_mask_t handed_hit;

  // A record covers slot_count slots from its first, modulo 32
  function automatic logic slot_covered(slot_t slot, slot_t first, slot_count_t count);
    slot_t distance;
    distance = slot - first;
    return slot_count_t'(distance) < count;
  endfunction

  // Keep the dispatch slot one-hot, and a copy of its slot information a cycle old. The copy is
  // stale in the cycle after the pointer moves or its slot opens, and no dispatch decision is
  // taken then. That costs a skipped triggered slice one cycle and nothing else, because the
  // record register or the emission time holds every other decision longer.
  assign dispatch_slot = dispatch_id_q[SlotW-1:0];
  assign dispatch_move = rec_load || slice_skip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatch_onehot_q <= slot_mask_t'(1);
    end else if (st_slots_start) begin
      dispatch_onehot_q <= slot_mask_t'(1) << st_slots_first_id[SlotW-1:0];
    end else if (dispatch_move) begin
      dispatch_onehot_q <= {dispatch_onehot_q[NumSlots-2:0], dispatch_onehot_q[NumSlots-1]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_info_q  <= '0;
      cand_fresh_q <= 1'b0;
    end else begin
      cand_info_q  <= slot_info_q[dispatch_slot];
      cand_fresh_q <= !st_slots_start && !dispatch_move && ((open_hit & dispatch_onehot_q) == '0);
    end
  end

  // Select the dispatch slot
  always_comb begin
    dispatch_pages = '0;
    dispatch_chain_mask = '0;
    dispatch_final_mask = '0;
    dispatch_dead_mask = '0;
    dispatch_flags = '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      slot_complete[slot]  = slot_state_q[slot] == SLOT_COMPLETE;
      slot_candidate[slot] = (slot_state_q[slot] == SLOT_OPEN) && !slot_closing_q[slot];
      if (dispatch_onehot_q[slot]) begin
        dispatch_pages = dispatch_pages | slot_pages_q[slot];
        dispatch_chain_mask = dispatch_chain_mask | slot_chain_mask_q[slot];
        dispatch_final_mask = dispatch_final_mask | slot_final_mask_q[slot];
        dispatch_dead_mask = dispatch_dead_mask | slot_dead_mask_q[slot];
        dispatch_flags = dispatch_flags | slot_flags_q[slot];
      end
    end
  end

  // Dispatch complete slices in ID order, passing over triggered ones, which only events read
  assign dispatch_complete = cand_fresh_q && ((dispatch_onehot_q & slot_complete) != '0);
  assign slice_ready = dispatch_complete && (cand_info_q.set.mode == MODE_STREAMING);
  assign slice_skip = dispatch_complete && (cand_info_q.set.mode == MODE_TRIGGERED);

  // The next slice in dispatch order is a candidate for early dispatch while it is open in a
  // streaming epoch and the run is running. A per-slot flag marks a decided close, so no ID
  // compare sits in this path, and a close decided in this cycle does not stop the load.
  //
  // Hold early dispatch while a triggered slice older than the candidate is in the table. Newer
  // triggered slices and an armed set do not hold it, because every slice with an early record
  // then closes before any triggered slice in the table does.
  assign cand_open = st_slots_running && !st_slots_open_pending && !trig_older_q &&
      cand_fresh_q && ((dispatch_onehot_q & slot_candidate) != '0) &&
      (cand_info_q.set.mode == MODE_STREAMING);

  // Emission time of the candidate, 30 cycles a page as 32p - 2p, tagged with its slice
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cand_pages_q <= '0;
      cand_pages_id_q <= '0;
      emit_cycles_q <= '0;
      emit_id_q <= '0;
    end else begin
      cand_pages_q <= dispatch_pages;
      cand_pages_id_q <= dispatch_id_q;
      emit_cycles_q <= ForecastW'({cand_pages_q, 5'b0}) - ForecastW'({cand_pages_q, 1'b0});
      emit_id_q <= cand_pages_id_q;
    end
  end

  // Dispatch early when the close is forecast within the emission time. Both results must be
  // for this slice, because the pointer moves at every load.
  assign early_ok = cand_open && wm_st_forecast_valid && (wm_st_forecast_id == dispatch_id_q) &&
      (emit_id_q == dispatch_id_q) && (wm_st_forecast <= emit_cycles_q);

  // Alternate records and events. The matcher's ready is decided a cycle ahead, so an event
  // loads whenever it meets that ready, and a slice record takes the register otherwise.
  assign slice_offer = slice_ready || early_ok;
  assign event_load = trig_st_ev_valid && event_ready_q;
  assign rec_load = !rec_valid_q && slice_offer && !event_load;
  assign early_load = rec_load && !slice_ready;
  assign rec_take = rec_valid_q && us_st_rec_ready;

  assign event_turn_d = (event_load || rec_load) ? rec_load : event_turn_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_turn_q <= 1'b0;
    end else begin
      event_turn_q <= event_turn_d;
    end
  end

  // Offer the matcher a ready from a flop, raised only for a cycle in which the record register
  // will be free. On the records' turn it waits for a cycle with no slice offer, because the
  // offer of the next cycle is not known yet. A slice record that appears after the ready rose
  // waits for one event at most.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_ready_q <= 1'b0;
    end else begin
      event_ready_q <= !rec_valid_d && (event_turn_d || !slice_offer);
    end
  end

  // Keep a copy of the low bits of the dispatch ID for the tracker's candidate alone, kept apart
  // by its keep attribute, because the ID's own flops also feed the slot selects
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dispatch_id_q  <= '0;
      dispatch_low_q <= '0;
    end else if (st_slots_start) begin
      dispatch_id_q  <= st_slots_first_id;
      dispatch_low_q <= depth_t'(st_slots_first_id);
    end else if (dispatch_move) begin
      dispatch_id_q  <= slice_id_step(dispatch_id_q);
      dispatch_low_q <= dispatch_low_q + 1'b1;
    end
  end

  // Chains made final in this cycle, for the record being loaded and for the one that waits
  assign load_final = (bm_chain_final_valid && (bm_chain_final.slot == dispatch_slot)) ?
      link_mask_t'(1) << bm_chain_final.link : '0;
  assign rec_final = (bm_chain_final_valid && (bm_chain_final.slot == rec_q.slot)) ?
      link_mask_t'(1) << bm_chain_final.link : '0;
  assign rec_complete = bm_st_flush_valid && (bm_st_flush_slot == rec_q.slot);
  assign rec_early_take = rec_take && rec_q.early;

  // Build the record of the dispatch candidate
  always_comb begin
    rec_slice = '0;
    rec_slice.early = !slice_ready;
    rec_slice.slot = dispatch_slot;
    rec_slice.slot_count = slot_count_t'(1);
    rec_slice.trigger_before = cand_info_q.set.trigger_before;
    rec_slice.slice_id = cand_info_q.slice_id;
    rec_slice.epoch = cand_info_q.epoch;
    rec_slice.start = cand_info_q.start;
    rec_slice.ticks = cand_info_q.set.slice_ticks;
    rec_slice.mode = cand_info_q.set.mode;
    rec_slice.uplinks = cand_info_q.set.uplinks;
    rec_slice.link_mask = cand_info_q.set.link_mask;
    if (slice_ready) begin
      rec_slice.chain_mask = dispatch_chain_mask;
      rec_slice.dead_mask  = dispatch_dead_mask;
    end else begin
      rec_slice.chain_mask = dispatch_final_mask | load_final;
      rec_slice.dead_mask  = wm_st_dead_mask & cand_info_q.set.link_mask;
    end
    rec_slice.flags = dispatch_flags;
  end

  // Keep the record in one register that drives the port. While the register is free it follows
  // the candidate or the matcher's event, so it holds the right one in the cycle a load fires.
  //
  // An early record waiting for a lane takes every chain made final meanwhile. When its slice
  // completes first, it leaves as an ordinary record with the final masks and flags.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_q <= '0;
    end else if (!rec_valid_q) begin
      if (event_load) begin
        rec_q <= trig_st_ev;
        rec_q.early <= 1'b0;
      end else begin
        rec_q <= rec_slice;
      end
    end else if (rec_q.early && rec_complete) begin
      rec_q.early <= 1'b0;
      rec_q.chain_mask <= slot_chain_mask_q[rec_q.slot];
      rec_q.dead_mask <= slot_dead_mask_q[rec_q.slot];
      rec_q.flags <= slot_flags_q[rec_q.slot];
    end else if (rec_q.early) begin
      rec_q.chain_mask <= rec_q.chain_mask | rec_final;
    end
  end

  // Load a copy of the record's slot that drives only the scheduler's port, kept apart from
  // rec_q.slot by its keep attribute, because the slot's own flops reach the port only behind
  // the buffers of their fan-out into the table's slot multiplexers.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_slot_port_q <= '0;
    end else if (!rec_valid_q) begin
      rec_slot_port_q <= event_load ? trig_st_ev.slot : dispatch_slot;
    end
  end

  assign rec_valid_d = event_load || rec_load || (rec_valid_q && !us_st_rec_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_q <= 1'b0;
    end else begin
      rec_valid_q <= rec_valid_d;
    end
  end

  // Load a copy of the record flag that drives only the scheduler's port, kept apart from
  // rec_valid_q by its keep attribute, because the flag's own flop reaches the port only behind
  // the buffers of its fan-out inside the table. The copy forms its load and clear from its own
  // value.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid_port_q <= 1'b0;
    end else if (!rec_valid_port_q && ((trig_st_ev_valid && event_ready_q) || slice_offer)) begin
      rec_valid_port_q <= 1'b1;
    end else if (rec_valid_port_q && us_st_rec_ready) begin
      rec_valid_port_q <= 1'b0;
    end
  end

  // Announce the completion of a slice whose record a lane took before close, one cycle after
  // its flush, so it comes strictly after the handover and after every chain-final report
  assign done_fire = bm_st_flush_valid &&
      (slot_handed_q[bm_st_flush_slot] || (rec_early_take && (rec_q.slot == bm_st_flush_slot)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_valid_q <= 1'b0;
      done_q <= '0;
    end else begin
      done_valid_q <= done_fire;
      if (done_fire) begin
        done_q.slot <= bm_st_flush_slot;
        done_q.chain_mask <= slot_chain_mask_q[bm_st_flush_slot];
        done_q.dead_mask <= slot_dead_mask_q[bm_st_flush_slot];
        done_q.flags <= slot_flags_q[bm_st_flush_slot];
      end
    end
  end

  // Release in ID order
  assign release_slot = release_id_q[SlotW-1:0];

  // Select the release slot through its own one-hot pointer, so the ID register feeds little
  // more than the matcher's port
  always_comb begin
    release_dispatched = 1'b0;
    release_unread = 1'b0;
    release_streaming = 1'b0;
    release_chain_mask = '0;
    release_poison_mask = '0;
    for (int slot = 0; slot < NumSlots; slot++) begin
      if (release_onehot_q[slot]) begin
        release_dispatched = release_dispatched || (slot_state_q[slot] == SLOT_DISPATCHED);
        release_unread = release_unread || ((slot_readers_q[slot] == '0) &&
            !reader_add_q[slot] && !st_slots_latency_pending[slot]);
        release_streaming = release_streaming || (slot_info_q[slot].set.mode == MODE_STREAMING);
        release_chain_mask = release_chain_mask | slot_chain_mask_q[slot];
        release_poison_mask = release_poison_mask | slot_poison_mask_q[slot];
      end
    end
  end

  // Wait for the latency read of the slice before its slot can be reused, and keep a
  // triggered slice until no pending or later trigger can reach it. A reader added in the last
  // cycle is not counted yet.
  assign rel_load = !rel_valid_q && release_dispatched && release_unread &&
      (release_streaming || st_slots_hold_done);
  assign rel_take = rel_valid_q && bm_st_rel_ready;

  // Advance at the load, so the matcher never looks up a slice being released
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_id_q <= '0;
      release_onehot_q <= slot_mask_t'(1);
    end else if (st_slots_start) begin
      release_id_q <= st_slots_first_id;
      release_onehot_q <= slot_mask_t'(1) << st_slots_first_id[SlotW-1:0];
    end else if (rel_load) begin
      release_id_q <= slice_id_step(release_id_q);
      release_onehot_q <= {release_onehot_q[NumSlots-2:0], release_onehot_q[NumSlots-1]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel_valid_q <= 1'b0;
      rel_q <= '0;
    end else if (rel_load) begin
      rel_valid_q <= 1'b1;
      rel_q.slot <= release_slot;
      rel_q.chain_mask <= release_chain_mask;
      rel_q.poison_mask <= release_poison_mask;
    end else if (rel_take) begin
      rel_valid_q <= 1'b0;
    end
  end

  // Decode slot events
  always_comb begin
    open_hit = '0;
    close_decide_hit = '0;
    close_take_hit = '0;
    flush_hit = '0;
    chain_hit = '0;
    trunc_hit = '0;
    dispatch_hit = '0;
    event_hit = '0;
    release_hit = '0;
    release_done_hit = '0;
    final_hit = '0;
    early_hit = '0;
    handed_hit = '0;
    open_hit = st_slots_open_hit;
    close_decide_hit[st_slots_oldest_slot] = st_slots_close_fire;
    close_take_hit[st_slots_close_slot] = st_slots_close_take;
    flush_hit[bm_st_flush_slot] = bm_st_flush_valid;
    chain_hit[pa_st_chain_slot] = pa_st_chain_valid;
    trunc_hit[pa_st_trunc_slot] = pa_st_trunc_valid;
    dispatch_hit = dispatch_onehot_q & {NumSlots{dispatch_move}};
    for (int slot = 0; slot < NumSlots; slot++) begin
      event_hit[slot] = event_load &&
          slot_covered(SlotW'(slot), trig_st_ev.slot, trig_st_ev.slot_count);
    end
    release_hit[rel_q.slot] = rel_take;
    release_done_hit[bm_st_rel_done_slot] = bm_st_rel_done_valid;
    final_hit[bm_chain_final.slot] = bm_chain_final_valid;
    early_hit = dispatch_onehot_q & {NumSlots{early_load}};
    handed_hit[rec_q.slot] = rec_early_take;
  end

  // Count a new reader a cycle after its load, off the path of the dispatch decision
  assign reader_add = (dispatch_hit & {NumSlots{!slice_skip}}) | event_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reader_add_q <= '0;
    end else begin
      reader_add_q <= reader_add;
    end
  end

  // Take the poisoned chains of lane completions, whose slots each slot decodes below
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_poison_q <= '0;
    end else begin
      for (int lane = 0; lane < NumUplinks; lane++) begin
        lane_poison_q[lane] <= fmt_st_done[lane].poison_mask;
      end
    end
  end

  // Pages started per slot, up to two in a cycle
  always_comb begin
    for (int slot = 0; slot < NumSlots; slot++) begin
      page_count[slot] = 2'((pa_st_page_valid[0] && (pa_st_page_slot[0] == SlotW'(slot)))) +
          2'((pa_st_page_valid[1] && (pa_st_page_slot[1] == SlotW'(slot))));
    end
  end

  // Slot state and per-slot records
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_slot
    slot_state_e state_d;
    logic [NumUplinks-1:0] lane_cover_q;
    logic [ReadersW-1:0] done_count;
    link_mask_t done_poison;

    always_comb begin
      state_d = slot_state_q[slot];
      unique case (slot_state_q[slot])
        SLOT_FREE: if (st_slots_open_state_hit[slot]) state_d = SLOT_OPEN;
        SLOT_OPEN: if (close_take_hit[slot]) state_d = SLOT_CLOSING;
        SLOT_CLOSING: begin
          if (flush_hit[slot]) state_d = slot_early_q[slot] ? SLOT_DISPATCHED : SLOT_COMPLETE;
        end
        SLOT_COMPLETE: if (dispatch_hit[slot]) state_d = SLOT_DISPATCHED;
        SLOT_DISPATCHED: if (release_hit[slot]) state_d = SLOT_RELEASING;
        SLOT_RELEASING: if (release_done_hit[slot]) state_d = SLOT_FREE;
        default: state_d = SLOT_FREE;
      endcase
    end

    // Decode lane completions
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lane_cover_q <= '0;
      end else begin
        for (int lane = 0; lane < NumUplinks; lane++) begin
          lane_cover_q[lane] <= fmt_st_done_valid[lane] &&
              slot_covered(SlotW'(slot), fmt_st_done[lane].slot, fmt_st_done[lane].slot_count);
        end
      end
    end

    always_comb begin
      done_count  = '0;
      done_poison = '0;
      for (int lane = 0; lane < NumUplinks; lane++) begin
        if (lane_cover_q[lane]) begin
          done_count  = done_count + 1'b1;
          done_poison = done_poison | lane_poison_q[lane];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_state_q[slot] <= SLOT_FREE;
      end else begin
        slot_state_q[slot] <= state_d;
      end
    end

    always_ff @(posedge clk) begin
      if (open_hit[slot]) begin
        slot_info_q[slot].slice_id <= st_slots_next_id;
        slot_info_q[slot].start <= st_slots_next_start;
        slot_info_q[slot].epoch <= st_slots_next_epoch;
        slot_info_q[slot].set <= st_slots_next_set;
      end
    end

    // Record flags and chains
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_flags_q[slot] <= '0;
        slot_chain_mask_q[slot] <= '0;
      end else if (open_hit[slot]) begin
        slot_flags_q[slot] <= '{truncated: st_slots_open_truncated, default: 1'b0};
        slot_chain_mask_q[slot] <= '0;
      end else begin
        if (close_decide_hit[slot]) begin
          slot_flags_q[slot].closed_by_depth <= st_slots_close_by_depth;
          slot_flags_q[slot].run_stop <= st_slots_close_by_stop;
          slot_flags_q[slot].forced <= st_slots_close_by_force;
        end
        if (trunc_hit[slot]) begin
          slot_flags_q[slot].truncated <= 1'b1;
        end
        if (chain_hit[slot]) begin
          slot_chain_mask_q[slot][pa_st_chain_link] <= 1'b1;
        end
      end
    end

    // Count pages and final chains
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_pages_q[slot] <= '0;
        slot_final_mask_q[slot] <= '0;
        slot_closing_q[slot] <= 1'b0;
        slot_early_q[slot] <= 1'b0;
        slot_handed_q[slot] <= 1'b0;
      end else if (open_hit[slot]) begin
        slot_pages_q[slot] <= '0;
        slot_final_mask_q[slot] <= '0;
        slot_closing_q[slot] <= 1'b0;
        slot_early_q[slot] <= 1'b0;
        slot_handed_q[slot] <= 1'b0;
      end else begin
        if (close_decide_hit[slot]) begin
          slot_closing_q[slot] <= 1'b1;
        end
        if (page_count[slot] != '0) begin
          slot_pages_q[slot] <= slot_pages_q[slot] + PageCountW'(page_count[slot]);
        end
        if (final_hit[slot]) begin
          slot_final_mask_q[slot][bm_chain_final.link] <= 1'b1;
        end
        if (early_hit[slot]) begin
          slot_early_q[slot] <= 1'b1;
        end
        if (handed_hit[slot]) begin
          slot_handed_q[slot] <= 1'b1;
        end
      end
    end

    // Take dead links
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_dead_mask_q[slot] <= '0;
      end else if (close_decide_hit[slot]) begin
        slot_dead_mask_q[slot] <= wm_st_dead_mask & slot_info_q[slot].set.link_mask;
      end
    end

    // Count readers, collect poison
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        slot_readers_q[slot] <= '0;
        slot_poison_mask_q[slot] <= '0;
      end else if (open_hit[slot]) begin
        slot_readers_q[slot] <= '0;
        slot_poison_mask_q[slot] <= '0;
      end else begin
        if (reader_add_q[slot] || (done_count != '0)) begin
          slot_readers_q[slot] <= slot_readers_q[slot] + ReadersW'(reader_add_q[slot]) - done_count;
        end
        if (done_count != '0) begin
          slot_poison_mask_q[slot] <= slot_poison_mask_q[slot] | done_poison;
        end
      end
    end

    // Show the slot
    assign slots_st_state[slot] = slot_state_q[slot];
    assign slots_st_info[slot] = slot_info_q[slot];
    assign slots_st_flags[slot] = slot_flags_q[slot];
    assign slots_st_chain_mask[slot] = slot_chain_mask_q[slot];
    assign slots_st_dead_mask[slot] = slot_dead_mask_q[slot];
    assign slots_st_busy[slot] = (slot_state_q[slot] != SLOT_FREE);
  end

  // Mark passed triggered slots
  slot_mask_t slot_trig_passed;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_trig_passed
    assign slot_trig_passed[slot] = (slot_info_q[slot].set.mode == MODE_TRIGGERED) &&
        ((slot_state_q[slot] == SLOT_DISPATCHED) || (slot_state_q[slot] == SLOT_RELEASING));
  end

  // Flag a triggered slice older than the dispatch pointer for the next cycle. The pointer
  // passes a triggered slice only by skipping it, so such a slice is one dispatched or being
  // released, or the one skipped now. No ID compare is needed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trig_older_q <= 1'b0;
    end else begin
      trig_older_q <= slice_skip || ((slot_trig_passed & ~release_done_hit) != '0);
    end
  end

  // Drive outputs
  assign st_trig_ev_ready = event_ready_q;
  assign st_us_rec_valid = rec_valid_port_q;
  always_comb begin
    st_us_rec = rec_q;
    st_us_rec.slot = rec_slot_port_q;
  end
  assign st_bm_rel_valid = rel_valid_q;
  assign st_bm_rel = rel_q;
  assign slots_st_rel_load = rel_load;
  assign slots_st_release_id = release_id_q;
  assign slots_st_release_onehot = release_onehot_q;
  assign slots_st_cand_valid = cand_open;
  assign slots_st_dispatch_id = dispatch_id_q;
  assign slots_st_dispatch_low = dispatch_low_q;
  assign slots_st_cand_info = cand_info_q;
  assign st_fmt_done_valid = done_valid_q;
  assign st_fmt_done = done_q;

endmodule
