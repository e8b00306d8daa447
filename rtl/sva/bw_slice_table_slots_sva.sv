// Slice table slots checker

module bw_slice_table_slots_sva
  import bw_pkg::*;
  import bw_slice_table_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rec_load,
    input logic slice_skip,
    input logic event_load,
    input logic slice_offer,
    input logic [ReadersW-1:0] slot_readers[NumSlots],
    input slice_id_t dispatch_id_q,
    input slot_mask_t dispatch_onehot_q,
    input slice_id_t release_id_q,
    input slot_mask_t release_onehot_q,
    input logic cand_fresh_q,
    input slot_info_t cand_info_q,
    input slot_info_t slot_info[NumSlots],
    input slot_mask_t slot_busy,
    input logic trig_older_q,
    input logic rec_valid_q,
    input rec_t rec_q,
    input logic trig_st_ev_valid,
    input logic st_trig_ev_ready,

    input logic st_slots_start,
    input slice_id_t st_slots_first_id,
    input logic st_slots_open,
    input slice_id_t st_slots_next_id,
    input mode_e st_slots_next_mode,
    input logic st_us_rec_valid,
    input rec_t st_us_rec,
    input logic us_st_rec_ready
);

  // One record loads at a time, and no slice is passed over while its record loads
  a_one_load :
  assert property (@(posedge clk) disable iff (!rst_n) !(rec_load && event_load))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_skip_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(rec_load && slice_skip))
  else bw_sva_pkg::fail($sformatf("%m"));

  // The scheduler's copies of the record flag and slot match the record in every cycle
  a_rec_valid_copy :
  assert property (@(posedge clk) disable iff (!rst_n) st_us_rec_valid == rec_valid_q)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_rec_slot_copy :
  assert property (@(posedge clk) disable iff (!rst_n) st_us_rec.slot == rec_q.slot)
  else bw_sva_pkg::fail($sformatf("%m"));

  // The matcher's ready rises only with the record register free
  a_event_ready_free :
  assert property (@(posedge clk) disable iff (!rst_n) st_trig_ev_ready |-> !rec_valid_q)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Track a slice offer passed over by an event, and an event passed over by a slice record
  logic offer_passed_q;
  logic event_passed_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_passed_q <= 1'b0;
      event_passed_q <= 1'b0;
    end else begin
      if (rec_load || !slice_offer) begin
        offer_passed_q <= 1'b0;
      end else if (event_load) begin
        offer_passed_q <= 1'b1;
      end
      if (event_load || !trig_st_ev_valid) begin
        event_passed_q <= 1'b0;
      end else if (rec_load) begin
        event_passed_q <= 1'b1;
      end
    end
  end

  // Neither a standing slice offer nor a waiting event is passed over twice in a row
  a_offer_passed_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   offer_passed_q && slice_offer |-> !event_load)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_event_passed_once :
  assert property (@(posedge clk) disable iff (!rst_n)
                   event_passed_q && trig_st_ev_valid |-> !rec_load)
  else bw_sva_pkg::fail($sformatf("%m"));

  // The one-hot dispatch and release slots follow their IDs, and a fresh copy of a slot in use is exact
  a_dispatch_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   dispatch_onehot_q == slot_mask_t'(1) << dispatch_id_q[SlotW-1:0])
  else bw_sva_pkg::fail($sformatf("%m"));

  a_release_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
                   release_onehot_q == slot_mask_t'(1) << release_id_q[SlotW-1:0])
  else bw_sva_pkg::fail($sformatf("%m"));

  a_candidate_fresh :
  assert property (@(posedge clk) disable iff (!rst_n)
                   cand_fresh_q && slot_busy[dispatch_id_q[SlotW-1:0]] |->
                   cand_info_q == slot_info[dispatch_id_q[SlotW-1:0]])
  else bw_sva_pkg::fail($sformatf("%m"));

  // The early dispatch hold names exactly the cycles with a triggered slice older than the
  // dispatch ID in the table
  slot_mask_t slot_trig_older;

  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_trig_older
    slice_id_t distance;
    assign distance = slot_info[slot].slice_id - dispatch_id_q;
    assign slot_trig_older[slot] = slot_busy[slot] &&
        (slot_info[slot].set.mode == MODE_TRIGGERED) && distance[SliceIdW-1];
  end

  a_trig_older_exact :
  assert property (@(posedge clk) disable iff (!rst_n) trig_older_q == (slot_trig_older != '0))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Reader counts never wrap
  for (genvar slot = 0; slot < NumSlots; slot++) begin : g_readers
    a_readers_below_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) slot_readers[slot] != '1)
    else bw_sva_pkg::fail($sformatf("%m"));
  end

  // Mode of every slice opened since the run start, and the next slice to open. The expected
  // slice steps over triggered slices as soon as they open, so the search below never spans
  // more slots than the table holds.
  logic [NumSlots-1:0] streaming_q;
  logic started_q;
  slice_id_t open_next_q;
  slice_id_t expect_q;
  slice_id_t expect_span;
  logic rec_take;

  assign expect_span = open_next_q - expect_q;
  assign rec_take = st_us_rec_valid && us_st_rec_ready && !st_us_rec.is_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      streaming_q <= '0;
      started_q <= 1'b0;
      open_next_q <= '0;
      expect_q <= '0;
    end else begin
      if (st_slots_start) begin
        started_q <= 1'b1;
        open_next_q <= st_slots_first_id;
        expect_q <= st_slots_first_id;
      end else if (rec_take) begin
        expect_q <= st_us_rec.slice_id + 1'b1;
      end else if (expect_span != '0 && !streaming_q[expect_q[SlotW-1:0]]) begin
        expect_q <= expect_q + 1'b1;
      end
      if (st_slots_open) begin
        streaming_q[st_slots_next_id[SlotW-1:0]] <= st_slots_next_mode == MODE_STREAMING;
        open_next_q <= st_slots_next_id + 1'b1;
      end
    end
  end

  // Find the oldest streaming slice not yet dispatched
  logic  expect_found;
  slot_t expect_step;

  always_comb begin
    expect_found = 1'b0;
    expect_step  = '0;
    for (int step = 0; step < NumSlots; step++) begin
      if (!expect_found && slice_id_t'(step) < expect_span &&
          streaming_q[expect_q[SlotW-1:0]+SlotW'(step)]) begin
        expect_found = 1'b1;
        expect_step  = SlotW'(step);
      end
    end
  end

  // Slice records leave in ID order, and no streaming slice is passed over
  a_dispatch_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   rec_take && started_q |->
                   expect_found && st_us_rec.slice_id == expect_q + slice_id_t'(expect_step))
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_slice_table_slots bw_slice_table_slots_sva u_bw_slice_table_slots_sva (
    .clk(clk),
    .rst_n(rst_n),
    .rec_load(rec_load),
    .slice_skip(slice_skip),
    .event_load(event_load),
    .slice_offer(slice_offer),
    .slot_readers(slot_readers_q),
    .dispatch_id_q(dispatch_id_q),
    .dispatch_onehot_q(dispatch_onehot_q),
    .release_id_q(release_id_q),
    .release_onehot_q(release_onehot_q),
    .cand_fresh_q(cand_fresh_q),
    .cand_info_q(cand_info_q),
    .slot_info(slot_info_q),
    .slot_busy(slots_st_busy),
    .trig_older_q(trig_older_q),
    .rec_valid_q(rec_valid_q),
    .rec_q(rec_q),
    .trig_st_ev_valid(trig_st_ev_valid),
    .st_trig_ev_ready(st_trig_ev_ready),
    .st_slots_start(st_slots_start),
    .st_slots_first_id(st_slots_first_id),
    .st_slots_open(st_slots_open_hit != '0),
    .st_slots_next_id(st_slots_next_id),
    .st_slots_next_mode(st_slots_next_set.mode),
    .st_us_rec_valid(st_us_rec_valid),
    .st_us_rec(st_us_rec),
    .us_st_rec_ready(us_st_rec_ready)
);
