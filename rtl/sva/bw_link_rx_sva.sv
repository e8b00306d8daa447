// Link receiver assertions

module bw_link_rx_sva
  import bw_pkg::*;
#(
    localparam int unsigned CountW = $clog2(RxFifoDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic rx_rtr_valid,
    input logic rtr_rx_ready,
    input rx_item_t rx_rtr_item,
    input rx_events_t rx_mon_events,
    input rx_counters_t rx_mon_counters,
    input logic rx_wm_activity,
    input logic rx_wm_capture,
    input age_t rx_wm_age,
    input logic phy_rx_valid,
    input logic [31:0] phy_rx_data,
    input logic phy_rx_ctrl,

    input logic locked,
    input logic newest_valid,
    input tick_time_t newest_time,
    input logic fifo_write,
    input logic fifo_commit,
    input logic fifo_rollback,
    input logic [CountW-1:0] fifo_visible_count,
    input logic [CountW-1:0] fifo_pending_count,
    input logic fifo_visible_full,
    input logic fifo_full,

    input logic word_valid_s2,
    input logic [TimeW/2-1:0] local_high_s2,
    input logic [TimeW/2-1:0] local_high_inc,
    input logic [TimeW/2-1:0] local_high_inc2,
    input logic [TimeW/2-1:0] local_high_dec,
    input logic word_valid_s3,
    input logic word_valid_s4,
    input logic [4:0] word_class_s4,
    input logic [2:0] word_load_s4,
    input logic trailer_s3,
    input logic crc_match_s3,
    input logic [FrameHitCountW-1:0] trailer_count_s3,
    input logic [HitOffsetW-1:0] hit_offset_s4,
    input tick_time_t word_time_s4,
    input logic frame_hit_word,
    input logic frame_trailer_word,
    input logic [FrameHitCountW-1:0] frame_hits,
    input logic [HitOffsetW-1:0] last_offset,
    input logic count_mismatch_s4,
    input logic hit_malformed_s4,
    input logic accepted_valid,
    input logic accepted_update,
    input tick_time_t accepted_time,
    input tick_time_t capture_time_s5,
    input logic behind_accepted
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // A capture leaves nine cycles after its word, with at least the cycles already spent
  localparam int unsigned CaptureDelay = 8;
  localparam int unsigned CaptureAgeMin = 8;

  logic pop;
  logic [31:0] committed_total_q;
  logic [31:0] popped_total_q;
  logic [31:0] order_from_q;
  tick_time_t last_popped_time_q;
  logic [CountW:0] fifo_total;
  logic [CountW-1:0] committed_now;

  logic phy_header;
  logic phy_trailer;
  logic [15:0] phy_crc_q;
  logic [15:0] phy_crc_seed;
  logic [15:0] phy_crc_next;
  logic phy_crc_match;

  assign pop = rx_rtr_valid && rtr_rx_ready;
  assign fifo_total = fifo_visible_count + fifo_pending_count;
  assign committed_now = (fifo_rollback ? '0 : fifo_pending_count) + CountW'(fifo_write);

  // Count entries made visible and entries taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      committed_total_q <= '0;
      popped_total_q <= '0;
    end else begin
      if (fifo_commit) begin
        committed_total_q <= committed_total_q + 32'(committed_now);
      end
      if (pop) begin
        popped_total_q <= popped_total_q + 1'b1;
      end
    end
  end

  // Restart the order check for items committed after a lock loss
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      order_from_q <= '0;
    end else if (rx_mon_events.lock_loss) begin
      order_from_q <= committed_total_q;
    end
  end

  always_ff @(posedge clk) begin
    if (pop) begin
      last_popped_time_q <= rx_rtr_item.tick_time;
    end
  end

  // Run a CRC of its own over the PHY words, restarted by every header
  assign phy_header = phy_rx_valid && phy_rx_ctrl && phy_rx_data[31:28] == FeTypeHeader;
  assign phy_trailer = phy_rx_valid && phy_rx_ctrl && phy_rx_data[31:28] == FeTypeTrailer;
  assign phy_crc_seed = phy_header ? 16'hFFFF : phy_crc_q;
  assign phy_crc_match = phy_rx_data[15:0] == phy_crc_q;

  bw_crc16 #(
      .DATA_W(32)
  ) u_phy_crc (
      .crc_in(phy_crc_seed),
      .data(phy_rx_data),
      .crc_out(phy_crc_next)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phy_crc_q <= 16'hFFFF;
    end else if (phy_rx_valid && (phy_header || !phy_rx_ctrl)) begin
      phy_crc_q <= phy_crc_next;
    end
  end

  // The trailer's CRC check reaches the extended time stage three cycles after its PHY word
  a_crc_match :
  assert property ($past(phy_trailer, 3) && trailer_s3 |-> crc_match_s3 == $past(phy_crc_match, 3))
  else bw_sva_pkg::fail($sformatf("%m"));

  // The copies of the word flags for the wide loads follow the flags
  a_word_load_copies :
  assert property (word_load_s4 == {word_class_s4[3], word_class_s4[4], word_class_s4[1]})
  else bw_sva_pkg::fail($sformatf("%m"));

  // Router handshake
  a_valid_held :
  assert property (rx_rtr_valid && !rtr_rx_ready |=> rx_rtr_valid)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_item_stable :
  assert property (rx_rtr_valid && !rtr_rx_ready |=> $stable(rx_rtr_item))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_item_known :
  assert property (rx_rtr_valid |-> !$isunknown(rx_rtr_item))
  else bw_sva_pkg::fail($sformatf("%m"));

  // FIFO bounds
  a_fifo_bound :
  assert property (fifo_total <= (CountW + 1)'(RxFifoDepth))
  else bw_sva_pkg::fail($sformatf("%m"));

  // The buffer registers its full flag ahead of time
  a_fifo_visible_full :
  assert property (fifo_visible_full == (fifo_visible_count == CountW'(RxFifoDepth)))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_fifo_full :
  assert property (fifo_full == (fifo_total == (CountW + 1)'(RxFifoDepth)))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_pending_bound :
  assert property (fifo_pending_count <= CountW'(FrameMaxHits))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_write_room :
  assert property (fifo_write && !fifo_rollback |-> fifo_total < (CountW + 1)'(RxFifoDepth))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_write_room_after_rollback :
  assert property (fifo_write && fifo_rollback |-> fifo_visible_count < CountW'(RxFifoDepth))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_rollback_commit_marker :
  assert property (fifo_commit && fifo_rollback |-> fifo_write)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Only committed entries reach the router
  a_visible_committed :
  assert property (32'(fifo_visible_count) == committed_total_q - popped_total_q)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_valid_committed :
  assert property (rx_rtr_valid == (committed_total_q != popped_total_q))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Items leave in time order while the link stays locked
  a_time_order :
  assert property (pop && (popped_total_q > order_from_q) |->
                   rx_rtr_item.tick_time >= last_popped_time_q)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Decision stage flags: one kind per valid word
  a_class_onehot :
  assert property ($onehot0(word_class_s4) && ((word_class_s4 != '0) == word_valid_s4))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Checks formed a stage early agree with the frame state they are used against
  a_hit_malformed_early :
  assert property (frame_hit_word |-> hit_malformed_s4 ==
                   ((frame_hits == FrameHitCountW'(FrameMaxHits)) || (hit_offset_s4 < last_offset)))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_count_mismatch_early :
  assert property ($past(
      word_valid_s3
  ) && frame_trailer_word |-> count_mismatch_s4 == ($past(
      trailer_count_s3
  ) != frame_hits))
  else bw_sva_pkg::fail($sformatf("%m"));

  // The late accepted time is taken from the capture register until it is loaded
  a_behind_accepted_early :
  assert property (word_valid_s4 && accepted_valid |-> behind_accepted ==
                   (word_time_s4 < (accepted_update ? capture_time_s5 : accepted_time)))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Error events only while locked, lock loss exactly when lock falls
  a_events_locked :
  assert property ((rx_mon_events.crc_error || rx_mon_events.framing_error ||
                    rx_mon_events.timestamp_error || rx_mon_events.overflow) |-> $past(
      locked
  ))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_lock_loss_fell :
  assert property (rx_mon_events.lock_loss == $fell(locked))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Counters rise by one per event
  a_crc_count :
  assert property (rx_mon_counters.crc_errors == $past(
      rx_mon_counters.crc_errors
  ) + 16'($past(
      rx_mon_events.crc_error
  )))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_framing_count :
  assert property (rx_mon_counters.framing_errors == $past(
      rx_mon_counters.framing_errors
  ) + 16'($past(
      rx_mon_events.framing_error
  )))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_lock_loss_count :
  assert property (rx_mon_counters.lock_losses == $past(
      rx_mon_counters.lock_losses
  ) + 16'($past(
      rx_mon_events.lock_loss
  )))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_timestamp_count :
  assert property (rx_mon_counters.timestamp_errors == $past(
      rx_mon_counters.timestamp_errors
  ) + 16'($past(
      rx_mon_events.timestamp_error
  )))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_overflow_count :
  assert property (rx_mon_counters.overflows == $past(
      rx_mon_counters.overflows
  ) + 16'($past(
      rx_mon_events.overflow
  )))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_frames_count :
  assert property ($changed(
      rx_mon_counters.frames
  ) |-> rx_mon_counters.frames == $past(
      rx_mon_counters.frames
  ) + 1'b1)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_hits_count :
  assert property ($changed(
      rx_mon_counters.hits
  ) |-> $changed(
      rx_mon_counters.frames
  ) && (rx_mon_counters.hits - $past(
      rx_mon_counters.hits
  ) <= 32'(FrameMaxHits)))
  else bw_sva_pkg::fail($sformatf("%m"));

  // A newest time comes from a word of this link and never moves backwards within a run
  a_capture_has_word :
  assert property (rx_wm_capture |-> $past(rx_wm_activity, CaptureDelay))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_capture_known :
  assert property (!$isunknown(rx_wm_capture) && (rx_wm_capture -> !$isunknown(rx_wm_age)))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_capture_age_floor :
  assert property (rx_wm_capture |-> rx_wm_age >= AgeW'(CaptureAgeMin))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_newest_forward :
  assert property (newest_valid && $past(newest_valid) |-> newest_time >= $past(newest_time))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Join the quarters of each local time step into the full step of the upper half
  a_local_steps :
  assert property (word_valid_s2 |-> local_high_inc == local_high_s2 + 1'b1 &&
                   local_high_inc2 == local_high_s2 + (TimeW / 2)'(2) &&
                   local_high_dec == local_high_s2 - 1'b1)
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_link_rx bw_link_rx_sva u_link_rx_sva (
    .clk(clk),
    .rst_n(local_rst_n),
    .rx_rtr_valid(rx_rtr_valid),
    .rtr_rx_ready(rtr_rx_ready),
    .rx_rtr_item(rx_rtr_item),
    .rx_mon_events(rx_mon_events),
    .rx_mon_counters(rx_mon_counters),
    .rx_wm_activity(rx_wm_activity),
    .rx_wm_capture(rx_wm_capture),
    .rx_wm_age(rx_wm_age),
    .phy_rx_valid(phy_rx_valid),
    .phy_rx_data(phy_rx_data),
    .phy_rx_ctrl(phy_rx_ctrl),
    .locked(locked_q),
    .newest_valid(newest_valid_q),
    .newest_time(newest_time_q),
    .fifo_write(fifo_write),
    .fifo_commit(fifo_commit),
    .fifo_rollback(fifo_rollback),
    .fifo_visible_count(u_fifo.visible_count_q),
    .fifo_pending_count(u_fifo.pending_count_q),
    .fifo_visible_full(fifo_visible_full),
    .fifo_full(fifo_full),
    .word_valid_s2(word_valid_s2),
    .local_high_s2(local_high_s2),
    .local_high_inc(local_high_inc),
    .local_high_inc2(local_high_inc2),
    .local_high_dec(local_high_dec),
    .word_valid_s3(word_valid_s3),
    .word_valid_s4(word_valid_s4),
    .word_class_s4(word_class_s4),
    .word_load_s4({header_load_s4, hit_load_s4, trailer_load_s4}),
    .trailer_s3(word_valid_s3 && word_kind_s3 == WORD_TRAILER),
    .crc_match_s3(crc_match_s3),
    .trailer_count_s3(trailer_count_s3),
    .hit_offset_s4(hit_offset_s4),
    .word_time_s4(word_time_s4),
    .frame_hit_word(word_class_s4.hit && locked_q && (frame_open || frame_drop)),
    .frame_trailer_word(word_class_s4.trailer && locked_q && (frame_open || frame_drop)),
    .frame_hits(frame_hits_q),
    .last_offset(last_offset_q),
    .count_mismatch_s4(count_mismatch_s4),
    .hit_malformed_s4(hit_malformed_s4),
    .accepted_valid(accepted_valid_q),
    .accepted_update(accepted_update_q),
    .accepted_time(accepted_time_q),
    .capture_time_s5(capture_time_s5),
    .behind_accepted(behind_accepted)
);
