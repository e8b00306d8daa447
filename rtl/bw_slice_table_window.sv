// Slice table window and close decision

module bw_slice_table_window
  import bw_pkg::*;
  import bw_slice_table_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Run state
    input slice_id_t st_window_first_id,
    input logic st_window_start,
    input logic st_window_running,
    input logic st_window_stopping,

    // Open of the next slice
    input logic st_window_open,
    input logic st_window_open_take,
    input slot_t st_window_next_slot,
    input slice_id_t st_window_next_id,
    input tick_time_t st_window_next_start,
    input slice_ticks_t st_window_next_ticks,
    input link_mask_t st_window_next_mask,
    input logic st_window_next_ready,
    input logic st_window_next_load,
    input logic st_window_open_truncated,
    input depth_t st_window_next_depth_d,

    // Close requests
    input logic rtr_st_beyond,
    input logic rtr_st_far,
    input window_tag_t rtr_st_beyond_tag,
    input logic st_window_far_allowed,
    input logic wm_st_close_valid,
    input slice_id_t wm_st_close_id,
    input logic adm_st_force,
    input logic st_window_drainable,
    input logic rtr_st_close_ready,

    // Router window events
    output logic window_st_open_valid,
    output logic window_st_open_valid_port,
    output win_open_t window_st_open,
    output logic window_st_close_valid,
    output slot_t window_st_close_slot,
    output slot_t window_st_close_slot_port,
    output window_tag_t window_st_tag,

    // Oldest open slice and the close taken this cycle
    output logic window_st_unclosed,
    output logic window_st_oldest_valid,
    output slice_id_t window_st_oldest_next_id,
    output depth_t window_st_oldest_low,
    output slot_t window_st_oldest_slot,
    output depth_t window_st_open_count,
    output logic window_st_full,
    output logic window_st_full_d,
    output logic window_st_close_fire,
    output logic window_st_close_take,
    output logic window_st_close_by_stop,
    output logic window_st_close_by_depth,
    output logic window_st_close_by_force
);

  localparam int unsigned IdHalfW = SliceIdW / 2;

  // Window state
  slice_id_t oldest_id_q;
  (* keep *) logic [IdHalfW-1:0] oldest_lower_inc;
  (* keep *) logic [SliceIdW-IdHalfW-1:0] oldest_upper_inc;
  slice_id_t oldest_next_id;
  (* keep *) depth_t oldest_low_q;
  depth_t open_count_q;
  depth_t open_count_up;
  depth_t open_count_down;
  logic full_q;
  logic full_d;
  window_tag_t window_tag_q;
  logic close_fire;
  logic close_take;
  logic close_by_stop;
  logic close_by_depth;
  logic close_by_watermark;
  logic close_by_force;
  slot_t oldest_slot;
  logic beyond_seen;
  logic far_seen;
  logic tag_move;
  logic far_credit_q;
  far_count_t far_left_q;
  logic unclosed_q;
  logic unclosed_d;
  logic next_follows;
  (* keep *) logic oldest_valid_port_q;

  // Router window events
  logic open_valid_q;
  win_open_t open_q;
  logic close_valid_q;
  slot_t close_slot_q;
  (* keep *) logic open_valid_port_q;
  (* keep *) slot_t close_slot_port_q;

  // Offer the open
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_q <= 1'b0;
      open_q <= '0;
    end else if (st_window_open) begin
      open_valid_q <= 1'b1;
      open_q.slot <= st_window_next_slot;
      open_q.slice_id <= st_window_next_id;
      open_q.start <= st_window_next_start;
      open_q.ticks <= st_window_next_ticks;
      open_q.link_mask <= st_window_next_mask;
      open_q.truncated <= st_window_open_truncated;
    end else if (st_window_open_take) begin
      open_valid_q <= 1'b0;
    end
  end

  // Close the oldest open slice. A watermark result counts only for the slice it was computed
  // for, and a slide request only for the window view the router computed it against.
  assign oldest_slot = oldest_id_q[SlotW-1:0];
  assign beyond_seen = rtr_st_beyond && (rtr_st_beyond_tag == window_tag_q);
  assign close_by_stop = st_window_stopping;
  assign close_by_watermark = st_window_running && wm_st_close_valid &&
      (wm_st_close_id == oldest_id_q);
  assign close_by_depth = st_window_running && (beyond_seen || far_credit_q) &&
      st_window_next_ready && full_q && !close_by_watermark;
  assign close_by_force = st_window_running && adm_st_force && !st_window_drainable &&
      !close_by_depth && !close_by_watermark;

  // A close waits while an open is offered, so the router never sees a close before its open
  assign close_fire = !close_valid_q && !open_valid_q && unclosed_q &&
      (close_by_stop || close_by_depth || close_by_watermark || close_by_force);
  assign close_take = close_valid_q && rtr_st_close_ready;

  // Step the oldest ID in two halves, the upper one chosen by the carry of the lower. The halves
  // are kept, or synthesis builds the step as a 32-bit ripple.
  assign oldest_lower_inc = oldest_id_q[IdHalfW-1:0] + 1'b1;
  assign oldest_upper_inc = oldest_id_q[SliceIdW-1:IdHalfW] + 1'b1;
  assign oldest_next_id = {
    (&oldest_id_q[IdHalfW-1:0]) ? oldest_upper_inc : oldest_id_q[SliceIdW-1:IdHalfW],
    oldest_lower_inc
  };

  // Keep a copy of the low bits of the oldest ID for the tracker's candidate alone, kept apart by
  // its keep attribute, because the ID's own flops also feed the close test
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      oldest_id_q  <= '0;
      oldest_low_q <= '0;
    end else if (st_window_start) begin
      oldest_id_q  <= st_window_first_id;
      oldest_low_q <= depth_t'(st_window_first_id);
    end else if (close_fire) begin
      oldest_id_q  <= oldest_next_id;
      oldest_low_q <= oldest_low_q + 1'b1;
    end
  end

  // Test whether the next ID follows the oldest
  assign next_follows = slice_id_follows(oldest_id_q, st_window_next_id);

  // Register whether a slice is open but not closed, which is whether the oldest ID differs
  // from the next ID after this edge. An open always leaves one, and a close alone leaves one
  // unless it takes the last.
  assign unclosed_d = !st_window_start &&
      (st_window_open || (close_fire ? !next_follows : unclosed_q));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unclosed_q <= 1'b0;
      oldest_valid_port_q <= 1'b0;
    end else begin
      unclosed_q <= unclosed_d;
      oldest_valid_port_q <= unclosed_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_valid_q <= 1'b0;
      close_slot_q  <= '0;
    end else if (close_fire) begin
      close_valid_q <= 1'b1;
      close_slot_q  <= oldest_id_q[SlotW-1:0];
    end else if (close_take) begin
      close_valid_q <= 1'b0;
    end
  end

  // Load copies of the open flag and the close slot that drive only the router's ports, kept
  // apart by their keep attribute, because their own flops also feed the table's decisions and
  // its slot decodes
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_valid_port_q <= 1'b0;
      close_slot_port_q <= '0;
    end else begin
      if (st_window_open) begin
        open_valid_port_q <= 1'b1;
      end else if (st_window_open_take) begin
        open_valid_port_q <= 1'b0;
      end
      if (close_fire) begin
        close_slot_port_q <= oldest_id_q[SlotW-1:0];
      end
    end
  end

  assign open_count_up   = open_count_q + 1'b1;
  assign open_count_down = open_count_q - 1'b1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_count_q <= '0;
    end else if (st_window_open != close_take) begin
      open_count_q <= st_window_open ? open_count_up : open_count_down;
    end
  end

  // Compare the count after this edge with the depth after it, for every outcome of the open and
  // the close, and register the result. The open and close decisions then start at a flop instead
  // of a compare, because their fanout already fills the cycle.
  always_comb begin
    if (st_window_open && !close_take) begin
      full_d = open_count_up >= st_window_next_depth_d;
    end else if (close_take && !st_window_open) begin
      full_d = open_count_down >= st_window_next_depth_d;
    end else begin
      full_d = open_count_q >= st_window_next_depth_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      full_q <= 1'b1;
    end else begin
      full_q <= full_d;
    end
  end

  // Tag the router's window view. The tag moves with every open the router takes and with
  // every new next set, so the router's end and next mask change together with it.
  assign tag_move = st_window_open_take || st_window_next_load;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_tag_q <= '0;
    end else if (tag_move) begin
      window_tag_q <= window_tag_q + 1'b1;
    end
  end

  // Keep a far request as a credit of depth closes. Its head lies beyond the newest open slice
  // until FarSlices more slices have opened, and the tag moves at least once per open, so the
  // credit ends when the tag has moved that often since the request's view. An open on its way
  // may belong to a set just applied, so no request is taken while one is offered.
  assign far_seen = rtr_st_far && (rtr_st_beyond_tag == window_tag_q) && !open_valid_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      far_credit_q <= 1'b0;
      far_left_q <= '0;
    end else if (!st_window_far_allowed) begin
      far_credit_q <= 1'b0;
    end else if (far_seen) begin
      far_credit_q <= 1'b1;
      far_left_q <= tag_move ? far_count_t'(FarSlices - 1) : far_count_t'(FarSlices);
    end else if (tag_move && far_credit_q) begin
      far_credit_q <= far_left_q != '0;
      far_left_q <= far_left_q - 1'b1;
    end
  end

  // Drive outputs
  assign window_st_open_valid = open_valid_q;
  assign window_st_open_valid_port = open_valid_port_q;
  assign window_st_open = open_q;
  assign window_st_close_valid = close_valid_q;
  assign window_st_close_slot = close_slot_q;
  assign window_st_close_slot_port = close_slot_port_q;
  assign window_st_tag = window_tag_q;

  assign window_st_unclosed = unclosed_q;
  assign window_st_oldest_valid = oldest_valid_port_q;
  assign window_st_oldest_next_id = oldest_next_id;
  assign window_st_oldest_low = oldest_low_q;
  assign window_st_oldest_slot = oldest_slot;
  assign window_st_open_count = open_count_q;
  assign window_st_full = full_q;
  assign window_st_full_d = full_d;
  assign window_st_close_fire = close_fire;
  assign window_st_close_take = close_take;
  assign window_st_close_by_stop = close_by_stop;
  assign window_st_close_by_depth = close_by_depth;
  assign window_st_close_by_force = close_by_force;

endmodule
