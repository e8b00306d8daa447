// Hit router subtract, classify and outcome stages

module bw_hit_router_stages
  import bw_pkg::*;
  import bw_hit_router_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Run and window state
    input logic rtr_stages_run_rise,
    input tick_time_t rtr_stages_run_start,
    input tick_time_t rtr_stages_base,
    input tick_time_t rtr_stages_window_end,
    input window_slice_t [MaxDepth-1:0] rtr_stages_window,
    input offset_t [MaxDepth-1:0] rtr_stages_start_offset,
    input logic [MaxDepth-1:0] rtr_stages_start_valid,

    // Granted items
    input logic [RouterLanes-1:0] rtr_stages_valid_s1,
    input grant_item_t [RouterLanes-1:0] rtr_stages_item_s1,

    // Stage registers, for the checks ahead of the arbiter
    output logic [RouterLanes-1:0] stages_rtr_valid_s2,
    output offset_item_t [RouterLanes-1:0] stages_rtr_item_s2,
    output logic [RouterLanes-1:0] stages_rtr_valid_s3,
    output class_item_t [RouterLanes-1:0] stages_rtr_item_s3,

    // Outcome of each lane
    output drop_e [RouterLanes-1:0] stages_rtr_outcome,
    output logic [RouterLanes-1:0] stages_rtr_push_valid,
    output rtr_item_t [RouterLanes-1:0] stages_rtr_push_item,
    output logic [RouterLanes-1:0] stages_rtr_time_valid,
    output logic [RouterLanes-1:0] stages_rtr_event_valid,

    // Waiting hits that the outcome stage will drop, a stage ahead
    output logic [RouterLanes-1:0] stages_rtr_wait_drop_s2
);

  localparam int unsigned Lanes = RouterLanes;

  logic [Lanes-1:0] valid_s2;
  offset_item_t [Lanes-1:0] item_s2;
  offset_item_t [Lanes-1:0] item_s2_d;
  logic [Lanes-1:0] valid_s3;
  class_item_t [Lanes-1:0] item_s3;
  class_item_t [Lanes-1:0] item_s3_d;
  logic [Lanes-1:0] out_placed;

  // Start of the newest slice each link placed an item in since the run started
  logic [NumLinks-1:0] chain_valid_q;
  tick_time_t [NumLinks-1:0] chain_start_q;
  logic [Lanes-1:0] chain_update;
  tick_time_t [Lanes-1:0] chain_update_start;
  logic [Lanes-1:0] chain_write_valid_q;
  link_t [Lanes-1:0] chain_write_link_q;
  tick_time_t [Lanes-1:0] chain_write_start_q;

  // Subtract base, form flags
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_subtract
    offset_t from_base;
    logic chain_valid;
    tick_time_t chain_start;

    // Take the offset from the low bits alone and the order from the part compare, so no
    // subtract runs across the whole time
    assign from_base =
        rtr_stages_item_s1[lane].tick_time[OffsetW-1:0] - rtr_stages_base[OffsetW-1:0];

    // Read the link's newest slice through a one-hot mux, since only 24 of 32 indexes exist, and
    // take a write still on its way to the table in its place
    always_comb begin
      chain_valid = 1'b0;
      chain_start = '0;
      for (int link = 0; link < NumLinks; link++) begin
        if (rtr_stages_item_s1[lane].link == LinkW'(link)) begin
          chain_valid = chain_valid | chain_valid_q[link];
          chain_start = chain_start | chain_start_q[link];
        end
      end
      for (int write = 0; write < Lanes; write++) begin
        if (chain_write_valid_q[write] &&
            chain_write_link_q[write] == rtr_stages_item_s1[lane].link) begin
          chain_valid = 1'b1;
          chain_start = chain_write_start_q[write];
        end
      end
    end

    always_comb begin
      item_s2_d[lane].kind = rtr_stages_item_s1[lane].kind;
      item_s2_d[lane].link = rtr_stages_item_s1[lane].link;
      item_s2_d[lane].close_slot = rtr_stages_item_s1[lane].close_slot;
      item_s2_d[lane].tick_time = rtr_stages_item_s1[lane].tick_time;
      item_s2_d[lane].payload = rtr_stages_item_s1[lane].payload;
      item_s2_d[lane].offset = from_base;
      item_s2_d[lane].before_window =
          !time_at_or_after(rtr_stages_item_s1[lane].tick_time, rtr_stages_base);
      item_s2_d[lane].beyond_window =
          time_at_or_after(rtr_stages_item_s1[lane].tick_time, rtr_stages_window_end);
      item_s2_d[lane].chain_valid = chain_valid;
      item_s2_d[lane].chain_start = chain_start;
      // Judge the run state as it was at the grant, so an item taken as the run starts is
      // classified the way its eligibility was decided
      item_s2_d[lane].prerun = !rtr_stages_item_s1[lane].started ||
          !time_at_or_after(rtr_stages_item_s1[lane].tick_time, rtr_stages_run_start);
      item_s2_d[lane].running = rtr_stages_item_s1[lane].running;
      item_s2_d[lane].wait_drop = rtr_stages_item_s1[lane].wait_drop;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s2 <= '0;
    end else begin
      valid_s2 <= rtr_stages_valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    item_s2 <= item_s2_d;
  end

  assign stages_rtr_valid_s2 = valid_s2;
  assign stages_rtr_item_s2  = item_s2;

  // Compare with open slices
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_classify
    logic [MaxDepth:0] at_or_after;
    link_mask_t link_bit;

    assign link_bit = link_mask_t'(1) << item_s2[lane].link;

    always_comb begin
      at_or_after = '0;
      for (int index = 0; index < MaxDepth; index++) begin
        at_or_after[index] = rtr_stages_start_valid[index] &&
            item_s2[lane].offset >= rtr_stages_start_offset[index];
      end

      item_s3_d[lane].kind = item_s2[lane].kind;
      item_s3_d[lane].link = item_s2[lane].link;
      item_s3_d[lane].close_slot = item_s2[lane].close_slot;
      item_s3_d[lane].tick_time = item_s2[lane].tick_time;
      item_s3_d[lane].payload = item_s2[lane].payload;
      item_s3_d[lane].offset = item_s2[lane].offset;
      item_s3_d[lane].before_window = item_s2[lane].before_window;
      item_s3_d[lane].beyond_window = item_s2[lane].beyond_window;
      // An item before the link's newest slice would reopen a chain that may be final
      item_s3_d[lane].behind_chain = item_s2[lane].chain_valid &&
          item_s2[lane].tick_time < item_s2[lane].chain_start;
      item_s3_d[lane].prerun = item_s2[lane].prerun;
      item_s3_d[lane].running = item_s2[lane].running;
      item_s3_d[lane].wait_drop = item_s2[lane].wait_drop;
      for (int index = 0; index < MaxDepth; index++) begin
        item_s3_d[lane].select[index]  = at_or_after[index] && !at_or_after[index+1];
        item_s3_d[lane].in_mask[index] = |(rtr_stages_window[index].link_mask & link_bit);
      end
    end
  end

  // Find the waiting hits to drop from the classify stage input. Every flag that decides the drop
  // is passed on unchanged, and a hit beyond the window is never behind its link's newest slice.
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_drop
    assign stages_rtr_wait_drop_s2[lane] = valid_s2[lane] && item_s2[lane].kind == RTR_HIT &&
        item_s2[lane].wait_drop && item_s2[lane].beyond_window && item_s2[lane].running &&
        !item_s2[lane].prerun;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s3 <= '0;
    end else begin
      valid_s3 <= valid_s2;
    end
  end

  always_ff @(posedge clk) begin
    item_s3 <= item_s3_d;
  end

  assign stages_rtr_valid_s3 = valid_s3;
  assign stages_rtr_item_s3  = item_s3;

  // Decide the outcome
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_outcome
    slot_t selected_slot;
    tick_time_t selected_time;
    tick_t selected_start;
    logic selected_in_mask;
    logic selected_truncated;
    logic is_item;

    always_comb begin
      selected_slot = '0;
      selected_time = '0;
      selected_start = '0;
      selected_truncated = 1'b0;
      for (int index = 0; index < MaxDepth; index++) begin
        if (item_s3[lane].select[index]) begin
          selected_slot = selected_slot | rtr_stages_window[index].slot;
          selected_time = selected_time | rtr_stages_window[index].start;
          selected_start = selected_start | rtr_stages_start_offset[index][TickW-1:0];
          selected_truncated = selected_truncated | rtr_stages_window[index].truncated;
        end
      end
      selected_in_mask = |(item_s3[lane].select & item_s3[lane].in_mask);
    end

    assign is_item = valid_s3[lane] && item_s3[lane].kind != RTR_CLOSE;

    always_comb begin
      if (item_s3[lane].prerun) begin
        stages_rtr_outcome[lane] = DROP_PRERUN;
      end else if (item_s3[lane].behind_chain) begin
        stages_rtr_outcome[lane] = DROP_STALE;
      end else if (item_s3[lane].beyond_window && !item_s3[lane].running) begin
        stages_rtr_outcome[lane] = DROP_STALE;
      end else if (item_s3[lane].beyond_window) begin
        stages_rtr_outcome[lane] = item_s3[lane].wait_drop ? DROP_TRUNCATED : DROP_MASKED;
      end else if (item_s3[lane].before_window || item_s3[lane].select == '0) begin
        stages_rtr_outcome[lane] = DROP_STALE;
      end else if (!selected_in_mask) begin
        stages_rtr_outcome[lane] = DROP_MASKED;
      end else if (selected_truncated) begin
        stages_rtr_outcome[lane] = DROP_TRUNCATED;
      end else begin
        stages_rtr_outcome[lane] = DROP_NONE;
      end
    end

    assign out_placed[lane] = is_item && stages_rtr_outcome[lane] == DROP_NONE;
    assign chain_update[lane] = out_placed[lane];
    assign chain_update_start[lane] = selected_time;
    assign stages_rtr_time_valid[lane] = is_item;
    assign stages_rtr_event_valid[lane] = is_item && item_s3[lane].kind == RTR_HIT &&
        stages_rtr_outcome[lane] != DROP_NONE;
    assign stages_rtr_push_valid[lane] = out_placed[lane] ||
        (valid_s3[lane] && item_s3[lane].kind == RTR_CLOSE);

    always_comb begin
      stages_rtr_push_item[lane].kind = item_s3[lane].kind;
      stages_rtr_push_item[lane].link = item_s3[lane].link;
      if (item_s3[lane].kind == RTR_CLOSE) begin
        stages_rtr_push_item[lane].slot = item_s3[lane].close_slot;
        stages_rtr_push_item[lane].tick = '0;
        stages_rtr_push_item[lane].payload = '0;
      end else begin
        stages_rtr_push_item[lane].slot = selected_slot;
        stages_rtr_push_item[lane].tick = item_s3[lane].offset[TickW-1:0] - selected_start;
        stages_rtr_push_item[lane].payload = item_s3[lane].payload;
      end
    end
  end

  // Register the newest slice of each placed item and write it to the table a cycle later,
  // because the outcome is too late to enable 48 bits in each of 24 entries. A link is granted
  // again three cycles after its last grant at the earliest, so its next item reads the write in
  // the subtract stage while it is still in this register. An update in the cycle the run starts
  // is dropped, as the table clear wins over it.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain_write_valid_q <= '0;
    end else begin
      chain_write_valid_q <= rtr_stages_run_rise ? '0 : chain_update;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      chain_write_link_q[lane]  <= item_s3[lane].link;
      chain_write_start_q[lane] <= chain_update_start[lane];
    end
  end

  // Remember the newest slice of each link
  for (genvar link = 0; link < NumLinks; link++) begin : g_chain
    logic [Lanes-1:0] hit_link;

    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      assign hit_link[lane] = chain_write_valid_q[lane] && chain_write_link_q[lane] == LinkW'(link);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        chain_valid_q[link] <= 1'b0;
      end else if (rtr_stages_run_rise) begin
        chain_valid_q[link] <= 1'b0;
      end else if (|hit_link) begin
        chain_valid_q[link] <= 1'b1;
      end
    end

    always_ff @(posedge clk) begin
      if (hit_link[1]) begin
        chain_start_q[link] <= chain_write_start_q[1];
      end else if (hit_link[0]) begin
        chain_start_q[link] <= chain_write_start_q[0];
      end
    end
  end

endmodule
