// Hit router

module bw_hit_router
  import bw_pkg::*;
(

    input logic clk,
    input logic rst_n,

    // Receiver FIFOs
    input logic [NumLinks-1:0] rx_rtr_valid,
    output logic [NumLinks-1:0] rtr_rx_ready,
    input rx_item_t [NumLinks-1:0] rx_rtr_item,
    input logic [NumLinks-1:0] rx_rtr_overflow,

    // Window events from the slice table
    input logic st_rtr_open_valid,
    output logic rtr_st_open_ready,
    // The router classifies by start and length and never needs the slice ID
    /* verilator lint_off UNUSEDSIGNAL */
    input win_open_t st_rtr_open,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic st_rtr_close_valid,
    output logic rtr_st_close_ready,
    input slot_t st_rtr_close_slot,
    input link_mask_t st_rtr_next_mask,
    input logic st_rtr_started,
    input logic st_rtr_running,
    input tick_time_t st_rtr_run_start_time,
    input window_tag_t st_rtr_window_tag,
    output logic rtr_st_beyond,
    output window_tag_t rtr_st_beyond_tag,

    // Links with items waiting beyond the window, to admission
    output link_mask_t rtr_adm_waiting,

    // Waiting hits dropped while the next slice cannot open
    input logic st_rtr_drop_waiting,
    output logic rtr_st_drop_busy,
    output logic rtr_st_drop_valid,
    output tick_time_t rtr_st_drop_time,

    // Placed items and tokens to page assembly, lane 0 first
    output logic [1:0] rtr_pa_valid,
    output rtr_item_t [1:0] rtr_pa_item,
    input logic pa_rtr_ready,

    // Link times for the watermark tracker
    output logic [1:0] rtr_wm_valid,
    output link_time_t [1:0] rtr_wm_time,

    // Drop events
    output logic [1:0] rtr_mon_valid,
    output hit_event_t [1:0] rtr_mon_event
);

  localparam int unsigned Lanes = 2;
  localparam int unsigned CountW = $clog2(MaxDepth + 1);

  typedef struct packed {
    slot_t slot;
    tick_time_t start;
    slice_ticks_t ticks;
    link_mask_t link_mask;
    logic truncated;
  } window_slice_t;

  // Granted item, subtract stage input
  typedef struct packed {
    rtr_kind_e kind;
    link_t link;
    slot_t close_slot;
    tick_time_t tick_time;
    payload_t payload;
    logic started;
    logic running;
    logic wait_drop;
  } grant_item_t;

  // Offset and flags, classify stage input
  typedef struct packed {
    rtr_kind_e kind;
    link_t link;
    slot_t close_slot;
    tick_time_t tick_time;
    payload_t payload;
    offset_t offset;
    logic before_window;
    logic beyond_window;
    logic prerun;
    logic running;
    logic wait_drop;
  } offset_item_t;

  // Selected slice, outcome stage input
  typedef struct packed {
    rtr_kind_e kind;
    link_t link;
    slot_t close_slot;
    tick_time_t tick_time;
    payload_t payload;
    offset_t offset;
    logic before_window;
    logic beyond_window;
    logic prerun;
    logic running;
    logic wait_drop;
    logic [MaxDepth-1:0] select;
    logic [MaxDepth-1:0] in_mask;
  } class_item_t;

  logic alive_q;

  // Run state
  logic running_q;
  logic started_q;
  tick_time_t run_start_q;
  link_mask_t next_mask_q;
  logic run_rise;

  // Window copy
  window_slice_t [MaxDepth-1:0] window_q;
  window_slice_t [MaxDepth-1:0] window_d;
  logic [CountW-1:0] count_q;
  logic [CountW-1:0] count_d;
  logic [MaxDepth-1:0] slice_valid_q;
  logic [MaxDepth-1:0] start_valid_q;
  tick_time_t base_q;
  tick_time_t end_q;
  tick_time_t end_d;
  link_mask_t union_q;
  link_mask_t union_d;
  offset_t [MaxDepth-1:0] start_offset_q;
  logic window_update;
  logic close_waiting;
  tick_time_t open_end;
  window_slice_t [MaxDepth-1:0] window_next[2];
  logic [CountW-1:0] count_next[2];
  tick_time_t end_next[2];
  link_mask_t union_next[2];

  // Window events
  logic open_fire;
  logic open_pending_q;
  window_slice_t open_q;
  logic close_fire;
  logic close_pending_q;
  slot_t close_slot_q;
  logic close_apply;
  logic token_in_flight;

  // Link heads
  logic [NumLinks-1:0] head_valid_q;
  rx_item_t [NumLinks-1:0] head_item_q;
  logic [NumLinks-1:0] head_load;
  logic [NumLinks-1:0] head_pop;
  logic [NumLinks-1:0] head_beyond_q;
  logic [NumLinks-1:0] head_fresh_q;
  logic [NumLinks-1:0] head_eligible;
  logic [NumLinks-1:0] head_waiting;
  logic drop_ok;
  logic drop_direct;
  logic [NumLinks-1:0] link_in_flight;
  logic [NumLinks-1:0] head_droppable;
  logic grant0_waiting;
  logic grant1_waiting;
  logic beyond_d;
  logic beyond_q;
  window_tag_t view_tag_q;
  window_tag_t head_tag_q;
  logic [NumLinks-1:0] lag_q;
  logic [NumLinks-1:0] overflowed_q;
  link_mask_t waiting_q;

  // Arbiter
  logic advance;
  logic can_grant;
  logic arb_accept;
  logic [NumLinks-1:0] arb_req;
  logic grant0_valid;
  link_t grant0_index;
  logic grant1_valid;
  link_t grant1_index;
  logic insert_token;
  rx_item_t grant0_item;
  rx_item_t grant1_item;

  // Pipeline
  logic [Lanes-1:0] valid_s1;
  grant_item_t [Lanes-1:0] item_s1;
  logic [Lanes-1:0] valid_s2;
  offset_item_t [Lanes-1:0] item_s2;
  offset_item_t [Lanes-1:0] item_s2_d;
  logic [Lanes-1:0] valid_s3;
  class_item_t [Lanes-1:0] item_s3;
  class_item_t [Lanes-1:0] item_s3_d;
  logic [Lanes-1:0] valid_s4;
  rtr_item_t [Lanes-1:0] item_s4;

  // Outcome stage results
  logic [Lanes-1:0] out_pa_valid;
  rtr_item_t [Lanes-1:0] out_pa_item;
  logic [Lanes-1:0] out_wm_valid;
  logic [Lanes-1:0] out_mon_valid;
  drop_e [Lanes-1:0] out_outcome;
  logic [Lanes-1:0] out_placed;

  logic [Lanes-1:0] wm_valid_q;
  link_time_t [Lanes-1:0] wm_time_q;
  logic [Lanes-1:0] mon_valid_q;
  hit_event_t [Lanes-1:0] mon_event_q;

  // Dropped waiting hits
  logic [Lanes-1:0] out_drop;
  logic [Lanes-1:0] pair_valid_q;
  tick_time_t [Lanes-1:0] pair_time_q;
  logic drop_later1;
  logic drop_valid_q;
  tick_time_t drop_time_q;

  // Waiting heads dropped at the arbiter while the pipeline is stalled
  logic [Lanes-1:0] direct_valid;
  logic [Lanes-1:0] direct_hit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_q <= 1'b0;
    end else begin
      alive_q <= 1'b1;
    end
  end

  // Register run state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running_q   <= 1'b0;
      started_q   <= 1'b0;
      run_start_q <= '0;
      next_mask_q <= '0;
      view_tag_q  <= '0;
    end else begin
      running_q   <= st_rtr_running;
      started_q   <= st_rtr_started;
      run_start_q <= st_rtr_run_start_time;
      next_mask_q <= st_rtr_next_mask;
      view_tag_q  <= st_rtr_window_tag;
    end
  end

  assign run_rise = st_rtr_running && !running_q;

  // Accept window events
  assign token_in_flight = (valid_s1[0] && item_s1[0].kind == RTR_CLOSE) ||
                           (valid_s2[0] && item_s2[0].kind == RTR_CLOSE) ||
                           (valid_s3[0] && item_s3[0].kind == RTR_CLOSE);

  assign rtr_st_open_ready = alive_q && !open_pending_q && count_q < CountW'(MaxDepth);
  assign rtr_st_close_ready = alive_q && !close_pending_q && !token_in_flight;
  assign open_fire = st_rtr_open_valid && rtr_st_open_ready;
  assign close_fire = st_rtr_close_valid && rtr_st_close_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_pending_q <= 1'b0;
    end else begin
      open_pending_q <= open_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (open_fire) begin
      open_q.slot <= st_rtr_open.slot;
      open_q.start <= st_rtr_open.start;
      open_q.ticks <= st_rtr_open.ticks;
      open_q.link_mask <= st_rtr_open.link_mask;
      open_q.truncated <= st_rtr_open.truncated;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_pending_q <= 1'b0;
      close_slot_q <= '0;
    end else if (close_fire) begin
      close_pending_q <= 1'b1;
      close_slot_q <= st_rtr_close_slot;
    end else if (insert_token) begin
      close_pending_q <= 1'b0;
    end
  end

  // Apply the close when its token leaves the outcome stage
  assign close_waiting = valid_s3[0] && item_s3[0].kind == RTR_CLOSE;
  assign close_apply = advance && close_waiting;

  assign open_end = open_q.start + TimeW'(open_q.ticks);

  // Form the next window both with and without the close, so the stall only picks between them
  for (genvar closing = 0; closing < 2; closing++) begin : g_next
    always_comb begin
      window_next[closing] = window_q;
      count_next[closing] = count_q;
      end_next[closing] = end_q;

      if (closing != 0) begin
        for (int index = 0; index < MaxDepth - 1; index++) begin
          window_next[closing][index] = window_q[index+1];
        end
        window_next[closing][MaxDepth-1] = '0;
        count_next[closing] = count_q - 1'b1;
      end

      if (open_pending_q) begin
        window_next[closing][count_next[closing][$clog2(MaxDepth)-1:0]] = open_q;
        count_next[closing] = count_next[closing] + 1'b1;
        end_next[closing] = open_end;
      end else if (run_rise && count_q == '0) begin
        end_next[closing] = st_rtr_run_start_time;
      end
    end

    always_comb begin
      union_next[closing] = '0;
      for (int index = 0; index < MaxDepth; index++) begin
        if (32'(index) < 32'(count_next[closing])) begin
          union_next[closing] = union_next[closing] | window_next[closing][index].link_mask;
        end
      end
    end
  end

  assign window_d = window_next[close_apply];
  assign count_d = count_next[close_apply];
  assign end_d = end_next[close_apply];
  assign union_d = union_next[close_apply];

  assign window_update = close_apply || open_pending_q || (run_rise && count_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_q <= '0;
      count_q <= '0;
      end_q <= '0;
      base_q <= '0;
      slice_valid_q <= '0;
      union_q <= '0;
    end else if (window_update) begin
      window_q <= window_d;
      count_q <= count_d;
      end_q <= end_d;
      base_q <= (count_d != '0) ? window_d[0].start : end_d;
      for (int index = 0; index < MaxDepth; index++) begin
        slice_valid_q[index] <= 32'(index) < 32'(count_d);
      end
      union_q <= union_d;
    end
  end

  // Form slice starts as offsets from the base, one cycle behind the window. The classify stage
  // reads them one cycle after the subtract stage read the base, so the two always agree. Only
  // the low 16 bits are needed because a start lies at most 61,440 ticks past the base.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_offset_q <= '0;
    end else begin
      for (int index = 0; index < MaxDepth; index++) begin
        start_offset_q[index] <= window_q[index].start[OffsetW-1:0] - base_q[OffsetW-1:0];
      end
    end
  end

  // Delay the valid bits with the offsets, so a slice just opened is not selected against the
  // stale offset of its entry
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_valid_q <= '0;
    end else begin
      start_valid_q <= slice_valid_q;
    end
  end

  // Load link heads
  for (genvar link = 0; link < NumLinks; link++) begin : g_head
    assign rtr_rx_ready[link] = alive_q && !head_valid_q[link];
    assign head_load[link] = rx_rtr_valid[link] && rtr_rx_ready[link];
    assign head_pop[link] = arb_accept &&
        ((grant0_valid && grant0_index == LinkW'(link)) ||
         (grant1_valid && grant1_index == LinkW'(link)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_valid_q[link] <= 1'b0;
      end else if (head_load[link] || head_pop[link]) begin
        head_valid_q[link] <= head_load[link];
      end
    end

    always_ff @(posedge clk) begin
      if (head_load[link]) begin
        head_item_q[link] <= rx_rtr_item[link];
      end
    end

    // Compare the head with the window end. The flag is fresh only when neither the head nor the
    // window changed since it was computed.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        head_beyond_q[link] <= 1'b0;
        head_fresh_q[link]  <= 1'b0;
      end else begin
        head_beyond_q[link] <= head_item_q[link].tick_time >= end_q;
        head_fresh_q[link]  <= head_valid_q[link] && !head_pop[link] && !window_update;
      end
    end

    // A head beyond the window waits while running, unless no slice can ever take its link or
    // waiting hits are being dropped
    assign head_waiting[link] = head_beyond_q[link] && running_q &&
        (next_mask_q[link] || union_q[link]);
    assign head_eligible[link] = head_valid_q[link] && head_fresh_q[link] &&
        (!head_waiting[link] || drop_ok);
    assign head_droppable[link] = head_valid_q[link] && head_fresh_q[link] && head_waiting[link] &&
        !link_in_flight[link];
  end

  // Drop waiting heads only while no open of an untruncated slice is on its way, so the window
  // they are judged against is the one the slice table sees. A head that a truncated slice would
  // take is dropped as TRUNCATED either way.
  assign drop_ok = alive_q && st_rtr_drop_waiting &&
      !(st_rtr_open_valid && !st_rtr_open.truncated) && !(open_pending_q && !open_q.truncated);

  // Keep dropping while no item can be granted, as when page assembly holds the pipeline for a
  // whole close walk, because the receivers overflow otherwise. The drops report in place of the
  // outcome stage, so they wait while it reports an item. A link with an item in the subtract or
  // classify stage waits too, so its watermark times stay in order.
  always_comb begin
    link_in_flight = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      if (valid_s1[lane] && item_s1[lane].kind != RTR_CLOSE) begin
        link_in_flight[item_s1[lane].link] = 1'b1;
      end
      if (valid_s2[lane] && item_s2[lane].kind != RTR_CLOSE) begin
        link_in_flight[item_s2[lane].link] = 1'b1;
      end
      if (valid_s3[lane] && item_s3[lane].kind != RTR_CLOSE) begin
        link_in_flight[item_s3[lane].link] = 1'b1;
      end
    end
  end

  assign drop_direct = drop_ok && !can_grant && (!advance || out_wm_valid == '0);

  // Ask for a slide, tagged with the window view it was computed against. The head flags were
  // formed a cycle before the mask is used, so the request is only raised when the view did
  // not change in between, and the slice table ignores it once its own tag has moved on.
  assign beyond_d = alive_q && running_q &&
      |(head_valid_q & head_fresh_q & head_beyond_q & next_mask_q) &&
      !open_fire && !open_pending_q && !close_fire && (head_tag_q == view_tag_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_tag_q <= '0;
      beyond_q <= 1'b0;
    end else begin
      head_tag_q <= view_tag_q;
      beyond_q <= beyond_d;
    end
  end

  assign rtr_st_beyond = beyond_q;
  // head_tag_q holds the view the request was formed against
  assign rtr_st_beyond_tag = head_tag_q;

  // Track the links whose items wait beyond the window, for admission
  for (genvar link = 0; link < NumLinks; link++) begin : g_lag
    // Remember an overflow until the receiver runs empty. The items it lost may lie beyond the
    // window, so until then a head inside the window does not show that the link caught up.
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        overflowed_q[link] <= 1'b0;
      end else if (rx_rtr_overflow[link]) begin
        overflowed_q[link] <= 1'b1;
      end else if (!head_valid_q[link] && !rx_rtr_valid[link]) begin
        overflowed_q[link] <= 1'b0;
      end
    end

    // Count a link as waiting from a head beyond the window to a later head inside it
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lag_q[link] <= 1'b0;
      end else if (!running_q) begin
        lag_q[link] <= 1'b0;
      end else if (head_valid_q[link] && head_fresh_q[link]) begin
        lag_q[link] <= head_beyond_q[link] || (lag_q[link] && overflowed_q[link]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= lag_q & next_mask_q;
    end
  end

  assign rtr_adm_waiting = waiting_q;

  // Grant two links. Grants stop while a close token is ahead of the outcome stage, so an item
  // behind the token is never classified against the old base.
  assign advance = !(|valid_s4) || pa_rtr_ready;
  assign can_grant = alive_q && advance && !close_pending_q && !token_in_flight;
  assign insert_token = advance && close_pending_q && !token_in_flight;
  assign arb_accept = can_grant || drop_direct;
  assign arb_req = can_grant ? head_eligible : (drop_direct ? head_droppable : '0);

  bw_rr_arb2 #(
      .N(NumLinks)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(arb_req),
      .accept(arb_accept),
      .grant0_valid(grant0_valid),
      .grant0_index(grant0_index),
      .grant1_valid(grant1_valid),
      .grant1_index(grant1_index)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= '0;
    end else if (advance) begin
      valid_s1[0] <= insert_token || (can_grant && grant0_valid);
      valid_s1[1] <= can_grant && grant1_valid;
    end
  end

  // Select the granted heads with one-hot muxes, since only 24 of 32 indexes exist
  always_comb begin
    grant0_item = '0;
    grant1_item = '0;
    grant0_waiting = 1'b0;
    grant1_waiting = 1'b0;
    for (int link = 0; link < NumLinks; link++) begin
      if (grant0_index == LinkW'(link)) begin
        grant0_item = grant0_item | head_item_q[link];
        grant0_waiting = grant0_waiting | head_waiting[link];
      end
      if (grant1_index == LinkW'(link)) begin
        grant1_item = grant1_item | head_item_q[link];
        grant1_waiting = grant1_waiting | head_waiting[link];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      if (insert_token) begin
        item_s1[0].kind <= RTR_CLOSE;
        item_s1[0].link <= '0;
        item_s1[0].close_slot <= close_slot_q;
        item_s1[0].tick_time <= '0;
        item_s1[0].payload <= '0;
        item_s1[0].started <= started_q;
        item_s1[0].running <= running_q;
        item_s1[0].wait_drop <= 1'b0;
      end else begin
        item_s1[0].kind <= (grant0_item.kind == ITEM_MARKER) ? RTR_MARKER : RTR_HIT;
        item_s1[0].link <= grant0_index;
        item_s1[0].close_slot <= '0;
        item_s1[0].tick_time <= grant0_item.tick_time;
        item_s1[0].payload <= grant0_item.payload;
        item_s1[0].started <= started_q;
        item_s1[0].running <= running_q;
        item_s1[0].wait_drop <= grant0_waiting;
      end
      item_s1[1].kind <= (grant1_item.kind == ITEM_MARKER) ? RTR_MARKER : RTR_HIT;
      item_s1[1].link <= grant1_index;
      item_s1[1].close_slot <= '0;
      item_s1[1].tick_time <= grant1_item.tick_time;
      item_s1[1].payload <= grant1_item.payload;
      item_s1[1].started <= started_q;
      item_s1[1].running <= running_q;
      item_s1[1].wait_drop <= grant1_waiting;
    end
  end


  // Subtract the base and form the flags
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_subtract
    logic [TimeW:0] from_base;

    assign from_base = {1'b0, item_s1[lane].tick_time} - {1'b0, base_q};

    always_comb begin
      item_s2_d[lane].kind = item_s1[lane].kind;
      item_s2_d[lane].link = item_s1[lane].link;
      item_s2_d[lane].close_slot = item_s1[lane].close_slot;
      item_s2_d[lane].tick_time = item_s1[lane].tick_time;
      item_s2_d[lane].payload = item_s1[lane].payload;
      item_s2_d[lane].offset = from_base[OffsetW-1:0];
      item_s2_d[lane].before_window = from_base[TimeW];
      item_s2_d[lane].beyond_window = item_s1[lane].tick_time >= end_q;
      // Judge the run state as it was at the grant, so an item taken as the run starts is
      // classified the way its eligibility was decided
      item_s2_d[lane].prerun = !item_s1[lane].started || item_s1[lane].tick_time < run_start_q;
      item_s2_d[lane].running = item_s1[lane].running;
      item_s2_d[lane].wait_drop = item_s1[lane].wait_drop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= '0;
    end else if (advance) begin
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      item_s2 <= item_s2_d;
    end
  end

  // Compare offsets with every open slice
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_classify
    logic [MaxDepth:0] at_or_after;
    link_mask_t link_bit;

    assign link_bit = link_mask_t'(1) << item_s2[lane].link;

    always_comb begin
      at_or_after = '0;
      for (int index = 0; index < MaxDepth; index++) begin
        at_or_after[index] = start_valid_q[index] && item_s2[lane].offset >= start_offset_q[index];
      end

      item_s3_d[lane].kind = item_s2[lane].kind;
      item_s3_d[lane].link = item_s2[lane].link;
      item_s3_d[lane].close_slot = item_s2[lane].close_slot;
      item_s3_d[lane].tick_time = item_s2[lane].tick_time;
      item_s3_d[lane].payload = item_s2[lane].payload;
      item_s3_d[lane].offset = item_s2[lane].offset;
      item_s3_d[lane].before_window = item_s2[lane].before_window;
      item_s3_d[lane].beyond_window = item_s2[lane].beyond_window;
      item_s3_d[lane].prerun = item_s2[lane].prerun;
      item_s3_d[lane].running = item_s2[lane].running;
      item_s3_d[lane].wait_drop = item_s2[lane].wait_drop;
      for (int index = 0; index < MaxDepth; index++) begin
        item_s3_d[lane].select[index]  = at_or_after[index] && !at_or_after[index+1];
        item_s3_d[lane].in_mask[index] = |(window_q[index].link_mask & link_bit);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= '0;
    end else if (advance) begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      item_s3 <= item_s3_d;
    end
  end

  // Decide the outcome
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_outcome
    slot_t selected_slot;
    tick_t selected_start;
    logic  selected_in_mask;
    logic  selected_truncated;
    logic  is_item;

    always_comb begin
      selected_slot = '0;
      selected_start = '0;
      selected_truncated = 1'b0;
      for (int index = 0; index < MaxDepth; index++) begin
        if (item_s3[lane].select[index]) begin
          selected_slot = selected_slot | window_q[index].slot;
          selected_start = selected_start | start_offset_q[index][TickW-1:0];
          selected_truncated = selected_truncated | window_q[index].truncated;
        end
      end
      selected_in_mask = |(item_s3[lane].select & item_s3[lane].in_mask);
    end

    assign is_item = valid_s3[lane] && item_s3[lane].kind != RTR_CLOSE;

    always_comb begin
      if (item_s3[lane].prerun) begin
        out_outcome[lane] = DROP_PRERUN;
      end else if (item_s3[lane].beyond_window && !item_s3[lane].running) begin
        out_outcome[lane] = DROP_STALE;
      end else if (item_s3[lane].beyond_window) begin
        out_outcome[lane] = item_s3[lane].wait_drop ? DROP_TRUNCATED : DROP_MASKED;
      end else if (item_s3[lane].before_window || item_s3[lane].select == '0) begin
        out_outcome[lane] = DROP_STALE;
      end else if (!selected_in_mask) begin
        out_outcome[lane] = DROP_MASKED;
      end else if (selected_truncated) begin
        out_outcome[lane] = DROP_TRUNCATED;
      end else begin
        out_outcome[lane] = DROP_NONE;
      end
    end

    assign out_placed[lane] = is_item && out_outcome[lane] == DROP_NONE;
    assign out_drop[lane] = is_item && item_s3[lane].kind == RTR_HIT &&
        item_s3[lane].wait_drop && item_s3[lane].beyond_window && item_s3[lane].running &&
        !item_s3[lane].prerun;
    assign out_wm_valid[lane] = is_item;
    assign out_mon_valid[lane] = is_item && item_s3[lane].kind == RTR_HIT &&
        out_outcome[lane] != DROP_NONE;
    assign out_pa_valid[lane] = out_placed[lane] ||
        (valid_s3[lane] && item_s3[lane].kind == RTR_CLOSE);

    always_comb begin
      out_pa_item[lane].kind = item_s3[lane].kind;
      out_pa_item[lane].link = item_s3[lane].link;
      if (item_s3[lane].kind == RTR_CLOSE) begin
        out_pa_item[lane].slot = item_s3[lane].close_slot;
        out_pa_item[lane].tick = '0;
        out_pa_item[lane].payload = '0;
      end else begin
        out_pa_item[lane].slot = selected_slot;
        out_pa_item[lane].tick = item_s3[lane].offset[TickW-1:0] - selected_start;
        out_pa_item[lane].payload = item_s3[lane].payload;
      end
    end
  end

  // Hold the page assembly lanes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s4 <= '0;
    end else if (advance) begin
      valid_s4 <= out_pa_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      item_s4 <= out_pa_item;
    end
  end

  assign rtr_pa_valid = valid_s4;
  assign rtr_pa_item  = item_s4;

  // Report times and drops once per item, from the outcome stage or from a direct drop
  assign direct_valid = {drop_direct && grant1_valid, drop_direct && grant0_valid};
  assign direct_hit[0] = direct_valid[0] && grant0_item.kind == ITEM_HIT;
  assign direct_hit[1] = direct_valid[1] && grant1_item.kind == ITEM_HIT;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wm_valid_q  <= '0;
      mon_valid_q <= '0;
    end else begin
      wm_valid_q  <= drop_direct ? direct_valid : (advance ? out_wm_valid : '0);
      mon_valid_q <= drop_direct ? direct_hit : (advance ? out_mon_valid : '0);
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (drop_direct && direct_valid[lane]) begin
        wm_time_q[lane].link <= (lane == 0) ? grant0_index : grant1_index;
        wm_time_q[lane].tick_time <= (lane == 0) ? grant0_item.tick_time : grant1_item.tick_time;
        mon_event_q[lane].link <= (lane == 0) ? grant0_index : grant1_index;
        mon_event_q[lane].outcome <= DROP_TRUNCATED;
      end else if (advance && out_wm_valid[lane]) begin
        wm_time_q[lane].link <= item_s3[lane].link;
        wm_time_q[lane].tick_time <= item_s3[lane].tick_time;
        mon_event_q[lane].link <= item_s3[lane].link;
        mon_event_q[lane].outcome <= out_outcome[lane];
      end
    end
  end

  // Collect the dropped waiting hits of each cycle. A direct drop and an outcome-stage drop
  // never share a cycle. The later of the two is picked in the next stage, because the compare
  // does not fit behind the arbiter.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_valid_q <= '0;
    end else begin
      pair_valid_q <= drop_direct ? direct_hit : (advance ? out_drop : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (drop_direct) begin
      pair_time_q[0] <= grant0_item.tick_time;
      pair_time_q[1] <= grant1_item.tick_time;
    end else if (advance) begin
      pair_time_q[0] <= item_s3[0].tick_time;
      pair_time_q[1] <= item_s3[1].tick_time;
    end
  end

  // Report the latest of them
  assign drop_later1 = !pair_valid_q[0] || (pair_time_q[1] > pair_time_q[0]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_valid_q <= 1'b0;
      drop_time_q  <= '0;
    end else begin
      drop_valid_q <= |pair_valid_q;
      if (|pair_valid_q) begin
        drop_time_q <= (pair_valid_q[1] && drop_later1) ? pair_time_q[1] : pair_time_q[0];
      end
    end
  end

  assign rtr_st_drop_valid = drop_valid_q;
  assign rtr_st_drop_time = drop_time_q;
  assign rtr_st_drop_busy = drop_valid_q || |pair_valid_q ||
      |(valid_s1 & {item_s1[1].wait_drop, item_s1[0].wait_drop}) ||
      |(valid_s2 & {item_s2[1].wait_drop, item_s2[0].wait_drop}) ||
      |(valid_s3 & {item_s3[1].wait_drop, item_s3[0].wait_drop});

  assign rtr_wm_valid  = wm_valid_q;
  assign rtr_wm_time   = wm_time_q;
  assign rtr_mon_valid = mon_valid_q;
  assign rtr_mon_event = mon_event_q;

endmodule
