// Slice order harness

module bw_slice_order_formal
  import bw_pkg::*;
  import bw_slice_table_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Window steps, in slice ID order
    input logic env_open,
    input mode_e env_mode,
    input logic [2:0] env_uplinks,
    input logic env_close,
    input logic env_flush,

    // Chain and truncation reports
    input logic  env_chain,
    input slot_t env_chain_slot,
    input link_t env_chain_link,
    input logic  env_trunc,
    input slot_t env_trunc_slot,

    // Events from the trigger matcher
    input logic  env_event,
    input slot_t env_event_slot,

    // Lanes, uplinks and release
    input logic [NumUplinks-1:0] env_lane_finish,
    input logic [NumUplinks-1:0] env_xoff,
    input logic env_release_ready,
    input logic env_release_done,
    input logic env_hold_done,
    input slot_mask_t env_latency_pending,

    // Run settings, taken while in reset
    input slice_id_t env_first_id,
    input slice_id_t env_first_event_id
);

  // Start in reset, then start the run once
  logic first_q = 1'b1;
  logic second_q = 1'b0;
  slice_id_t first_id;
  slice_id_t first_event_id;

  always_ff @(posedge clk) begin
    first_q  <= 1'b0;
    second_q <= first_q;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_id <= env_first_id;
      first_event_id <= env_first_event_id;
    end
  end

  always_comb begin
    if (first_q)
      assume (!rst_n);
      else assume (rst_n);
  end

  // Dispatch handshakes
  logic trig_st_ev_valid;
  logic st_trig_ev_ready;
  logic st_us_rec_valid;
  rec_t st_us_rec;
  logic us_st_rec_ready;

  // Window state of the rest of the slice table
  slice_id_t open_next_q;
  slice_id_t close_next_q;
  slice_id_t flush_next_q;
  slice_id_t event_next_q;
  logic open_fire;
  logic close_fire;
  logic flush_fire;
  slot_mask_t slots_busy;
  slot_mask_t open_hit;

  assign open_fire  = !second_q && env_open && !slots_busy[open_next_q[SlotW-1:0]];

  // Name the opened slot as the slice table does, one bit per slot
  assign open_hit = open_fire ? slot_mask_t'(1) << open_next_q[SlotW-1:0] : '0;
  assign close_fire = !second_q && env_close && close_next_q != open_next_q;
  assign flush_fire = !second_q && env_flush && flush_next_q != close_next_q;

  always_comb begin
    if (env_open) assume (env_uplinks >= 3'd1 && env_uplinks <= 3'(NumUplinks));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_next_q  <= '0;
      close_next_q <= '0;
      flush_next_q <= '0;
      event_next_q <= '0;
    end else if (second_q) begin
      open_next_q  <= first_id;
      close_next_q <= first_id;
      flush_next_q <= first_id;
      event_next_q <= first_event_id;
    end else begin
      if (open_fire) open_next_q <= open_next_q + 1'b1;
      if (close_fire) close_next_q <= close_next_q + 1'b1;
      if (flush_fire) flush_next_q <= flush_next_q + 1'b1;
      if (trig_st_ev_valid && st_trig_ev_ready) event_next_q <= event_next_q + 1'b1;
    end
  end

  // Parameter set of a new slice, with only mode and uplink count free
  cfg_set_t next_set;

  always_comb begin
    next_set = '0;
    next_set.slice_ticks = slice_ticks_t'(MinSliceTicks);
    next_set.depth = depth_t'(1);
    next_set.link_mask = '1;
    next_set.mode = env_mode;
    next_set.uplinks = env_uplinks;
  end

  // Events cover no slot, so reader counts stay with the slice records
  rec_t event_rec;

  assign trig_st_ev_valid = env_event && !second_q;

  always_comb begin
    event_rec = '0;
    event_rec.is_event = 1'b1;
    event_rec.slot = env_event_slot;
    event_rec.slice_id = event_next_q;
    event_rec.mode = MODE_TRIGGERED;
    event_rec.uplinks = 3'(NumUplinks);
  end

  // Lanes hold a record until they finish it
  logic [NumUplinks-1:0] lane_busy_q;
  lane_done_t [NumUplinks-1:0] lane_rec_q;
  logic [NumUplinks-1:0] lane_done;
  lane_done_t [NumUplinks-1:0] lane_done_info;
  logic [NumUplinks-1:0] us_fmt_start_valid;
  rec_t us_fmt_rec;

  assign lane_done = lane_busy_q & env_lane_finish;

  always_comb begin
    lane_done_info = lane_rec_q;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_busy_q <= '0;
    end else begin
      lane_busy_q <= (lane_busy_q & ~lane_done) | us_fmt_start_valid;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NumUplinks; lane++) begin
      if (us_fmt_start_valid[lane]) begin
        lane_rec_q[lane] <= '0;
        lane_rec_q[lane].is_event <= us_fmt_rec.is_event;
        lane_rec_q[lane].slot <= us_fmt_rec.slot;
        lane_rec_q[lane].slot_count <= us_fmt_rec.slot_count;
      end
    end
  end

  // Release completes some time after it is taken
  logic release_busy_q;
  slot_t release_slot_q;
  logic st_bm_rel_valid;
  release_req_t st_bm_rel;
  logic release_ready;

  assign release_ready = env_release_ready && !release_busy_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_busy_q <= 1'b0;
      release_slot_q <= '0;
    end else if (st_bm_rel_valid && release_ready) begin
      release_busy_q <= 1'b1;
      release_slot_q <= st_bm_rel.slot;
    end else if (env_release_done) begin
      release_busy_q <= 1'b0;
    end
  end

  // Devices under proof

  bw_slice_table_slots u_slots (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .st_slots_first_id       (first_id),
      .st_slots_start          (second_q),
      .st_slots_open_hit       (open_hit),
      .st_slots_open_state_hit (open_hit),
      .st_slots_next_id        (open_next_q),
      .st_slots_next_start     ('0),
      .st_slots_next_epoch     ('0),
      .st_slots_next_set       (next_set),
      .st_slots_open_truncated (1'b0),
      .st_slots_close_fire     (close_fire),
      .st_slots_oldest_slot    (close_next_q[SlotW-1:0]),
      .st_slots_close_by_depth (1'b0),
      .st_slots_close_by_stop  (1'b0),
      .st_slots_close_by_force (1'b0),
      .st_slots_close_take     (close_fire),
      .st_slots_close_slot     (close_next_q[SlotW-1:0]),
      .wm_st_dead_mask         ('0),
      .pa_st_chain_valid       (env_chain),
      .pa_st_chain_slot        (env_chain_slot),
      .pa_st_chain_link        (env_chain_link),
      .pa_st_trunc_valid       (env_trunc),
      .pa_st_trunc_slot        (env_trunc_slot),
      .bm_st_flush_valid       (flush_fire),
      .bm_st_flush_slot        (flush_next_q[SlotW-1:0]),
      .trig_st_ev_valid        (trig_st_ev_valid),
      .trig_st_ev              (event_rec),
      .st_trig_ev_ready        (st_trig_ev_ready),
      .st_us_rec_valid         (st_us_rec_valid),
      .st_us_rec               (st_us_rec),
      .us_st_rec_ready         (us_st_rec_ready),
      .fmt_st_done_valid       (lane_done),
      .fmt_st_done             (lane_done_info),
      .st_slots_hold_done      (env_hold_done),
      .st_slots_latency_pending(env_latency_pending),
      .st_bm_rel_valid         (st_bm_rel_valid),
      .st_bm_rel               (st_bm_rel),
      .bm_st_rel_ready         (release_ready),
      .bm_st_rel_done_valid    (release_busy_q && env_release_done),
      .bm_st_rel_done_slot     (release_slot_q),
      .slots_st_rel_load       (),
      .slots_st_release_id     (),
      .slots_st_state          (),
      .slots_st_info           (),
      .slots_st_flags          (),
      .slots_st_chain_mask     (),
      .slots_st_dead_mask      (),
      .slots_st_busy           (slots_busy)
  );

  bw_uplink_sched u_sched (
      .clk               (clk),
      .rst_n             (rst_n),
      .st_us_rec_valid   (st_us_rec_valid),
      .st_us_rec         (st_us_rec),
      .us_st_rec_ready   (us_st_rec_ready),
      .us_fmt_start_valid(us_fmt_start_valid),
      .us_fmt_rec        (us_fmt_rec),
      .fmt_us_idle       (~lane_busy_q),
      .fmt_us_tvalid     ('0),
      .fmt_us_tdata      ('0),
      .fmt_us_tlast      ('0),
      .us_fmt_tready     (),
      .up_tdata          (),
      .up_tvalid         (),
      .up_tlast          (),
      .up_tready         ('1),
      .up_xoff           (env_xoff)
  );

  // Mode of every slice opened and not yet passed by the dispatch
  logic [NumSlots-1:0] streaming_q;
  slice_id_t expect_q;

  always_ff @(posedge clk) begin
    if (open_fire) streaming_q[open_next_q[SlotW-1:0]] <= env_mode == MODE_STREAMING;
  end

  // Find the oldest streaming slice not yet dispatched
  logic expect_found;
  slice_id_t expect_id;
  slice_id_t expect_span;
  slot_t expect_step;

  assign expect_span = open_next_q - expect_q;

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

  assign expect_id = expect_q + slice_id_t'(expect_step);

  logic rec_take;

  assign rec_take = st_us_rec_valid && us_st_rec_ready && !st_us_rec.is_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_q <= '0;
    end else if (second_q) begin
      expect_q <= first_id;
    end else if (rec_take) begin
      expect_q <= st_us_rec.slice_id + 1'b1;
    end else if (expect_span != '0 && !streaming_q[expect_q[SlotW-1:0]]) begin
      expect_q <= expect_q + 1'b1;
    end
  end

  // Last slice ID started on each uplink
  logic [NumUplinks-1:0] uplink_seen_q;
  slice_id_t [NumUplinks-1:0] uplink_last_q;
  logic [NumUplinks-1:0] uplink_start;

  assign uplink_start = st_us_rec.is_event ? '0 : us_fmt_start_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      uplink_seen_q <= '0;
      uplink_last_q <= '0;
    end else begin
      for (int uplink = 0; uplink < NumUplinks; uplink++) begin
        if (uplink_start[uplink]) begin
          uplink_seen_q[uplink] <= 1'b1;
          uplink_last_q[uplink] <= us_fmt_rec.slice_id;
        end
      end
    end
  end

  logic uplink_rising;

  always_comb begin
    uplink_rising = 1'b1;
    for (int uplink = 0; uplink < NumUplinks; uplink++) begin
      if (uplink_start[uplink] && uplink_seen_q[uplink] && $signed(
              us_fmt_rec.slice_id - uplink_last_q[uplink]
          ) <= 0) begin
        uplink_rising = 1'b0;
      end
    end
  end

  // Properties
  always_comb begin
    if (rst_n) begin
      a_dispatch_in_order : assert (!rec_take || (expect_found && st_us_rec.slice_id == expect_id));
      a_uplink_rising : assert (uplink_rising);
      c_second_record : cover ((uplink_start & uplink_seen_q) != '0);
    end
  end

endmodule
