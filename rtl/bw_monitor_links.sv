// Per-link counters and snapshot

module bw_monitor_links
  import bw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Link select and snapshot
    input logic mon_links_select_write,
    input logic mon_links_select_strobe,
    input logic [LinkW-1:0] mon_links_select_wdata,
    input logic mon_links_snapshot_take,
    output logic [LinkW-1:0] links_mon_select,

    // Event sources
    input rx_counters_t [NumLinks-1:0] rx_mon_counters,
    input logic [1:0] rtr_mon_valid,
    input hit_event_t [1:0] rtr_mon_event,
    input logic [1:0] pa_mon_valid,
    input hit_event_t [1:0] pa_mon_event,
    input logic [NumUplinks-1:0] fmt_mon_trunc_valid,
    input trunc_count_t [NumUplinks-1:0] fmt_mon_trunc,
    input link_mask_t wm_mon_timeout,
    output logic [NumLinks-1:0] links_stats_timeout,

    // Snapshot of the selected link
    output logic [31:0] links_mon_snap_placed,
    output logic [31:0] links_mon_snap_stale,
    output logic [31:0] links_mon_snap_masked,
    output logic [31:0] links_mon_snap_truncated,
    output logic [31:0] links_mon_snap_prerun,
    output logic [31:0] links_mon_snap_timeouts,
    output rx_counters_t links_mon_snap_rx
);

  localparam int unsigned EventIncW = 2;
  localparam int unsigned PairIncW = ChainHitsW + 1;
  localparam int unsigned TruncIncW = ChainHitsW + 3;
  localparam int unsigned AddLowW = 10;
  localparam int unsigned AddMidW = TruncIncW + 1 - AddLowW;
  localparam int unsigned AddHighW = 32 - (TruncIncW + 1);

  if (NumUplinks != 4) begin : g_bad_lanes
    $error("bw_monitor_links: the truncation adder tree expects four lanes");
  end

  // Per-link counters
  typedef struct packed {
    logic [31:0] placed;
    logic [31:0] stale;
    logic [31:0] masked;
    logic [31:0] truncated;
    logic [31:0] prerun;
    logic [31:0] timeouts;
  } link_counters_t;

  // Small-step counters
  typedef struct packed {
    logic [31:0] stale;
    logic [31:0] masked;
    logic [31:0] prerun;
    logic [31:0] timeouts;
  } link_counts_t;

  typedef struct packed {
    logic stale;
    logic masked;
    logic prerun;
    logic timeouts;
  } link_carries_t;

  typedef struct packed {
    logic [31-AddLowW:0] stale;
    logic [31-AddLowW:0] masked;
    logic [31-AddLowW:0] prerun;
    logic [31-AddLowW:0] timeouts;
  } link_highs_t;

  typedef struct packed {
    logic [EventIncW-1:0] placed;
    logic [1:0][PairIncW-1:0] discarded;
    logic [EventIncW-1:0] stale;
    logic [EventIncW-1:0] masked;
    logic [EventIncW:0] truncated;
    logic [EventIncW-1:0] prerun;
    logic timeout;
  } link_incs_t;

  // A counter that takes large deltas, as a partial sum, the carry still to be added above its
  // low bits, the step still to be taken by its upper bits, and its upper bits plus and minus one
  typedef struct packed {
    logic [31:0] count;
    logic carry;
    logic step_up;
    logic step_down;
    logic [AddHighW-1:0] high_up;
    logic [AddHighW-1:0] high_down;
  } split_sum_t;

  typedef struct packed {
    logic [EventIncW-1:0] stale;
    logic [EventIncW-1:0] masked;
    logic [EventIncW-1:0] prerun;
    logic timeout;
    logic [TruncIncW-1:0] truncated;
    logic [TruncIncW:0] placed_delta;
  } link_net_t;

  // Add a signed delta to a counter held as a partial sum and a carry out of its low bits. The
  // carry is registered and added to the middle bits in the next cycle. The carry or borrow out
  // of the middle bits is registered as well and steps the upper bits in the next cycle. The
  // upper bits keep their neighbours one up and one down in registers, so a step only selects.
  function automatic split_sum_t add_split(input split_sum_t sum, input logic [TruncIncW:0] delta);
    split_sum_t result;
    logic [AddLowW:0] low;
    logic [AddMidW:0] mid;
    logic [AddHighW-1:0] high;
    high = sum.count[31:TruncIncW+1];
    low = {1'b0, sum.count[AddLowW-1:0]} + {1'b0, delta[AddLowW-1:0]};
    mid = {1'b0, sum.count[TruncIncW:AddLowW]} + {1'b0, delta[TruncIncW:AddLowW]} +
        AddMidW'(sum.carry);
    result.carry = low[AddLowW];
    result.count[TruncIncW:0] = {mid[AddMidW-1:0], low[AddLowW-1:0]};
    result.step_up = !delta[TruncIncW] && mid[AddMidW];
    result.step_down = delta[TruncIncW] && !mid[AddMidW];
    unique case ({sum.step_down, sum.step_up})
      2'b10: begin
        result.count[31:TruncIncW+1] = sum.high_down;
        result.high_up = high;
        result.high_down = sum.high_down - 1'b1;
      end
      2'b01: begin
        result.count[31:TruncIncW+1] = sum.high_up;
        result.high_up = sum.high_up + 1'b1;
        result.high_down = high;
      end
      default: begin
        result.count[31:TruncIncW+1] = high;
        result.high_up = sum.high_up;
        result.high_down = sum.high_down;
      end
    endcase
    return result;
  endfunction

  // Take the pending step of the upper bits, leaving the low carry still to be added
  function automatic logic [31:0] take_step(
      input logic [31:0] count, input logic step_up, input logic step_down,
      input logic [AddHighW-1:0] high_up, input logic [AddHighW-1:0] high_down);
    logic [AddHighW-1:0] high;
    unique case ({step_down, step_up})
      2'b10: high = high_down;
      2'b01: high = high_up;
      default: high = count[31:TruncIncW+1];
    endcase
    return {high, count[TruncIncW:0]};
  endfunction

  // Add a small increment to the low bits of a counter, with the carry out on top
  function automatic logic [AddLowW:0] add_low(input logic [AddLowW-1:0] low,
                                               input logic [EventIncW-1:0] inc);
    return {1'b0, low} + (AddLowW + 1)'(inc);
  endfunction

  // Give a counter's value from its partial sum and the carry still to be added
  function automatic logic [31:0] add_carry(input logic [31:0] count, input logic carry);
    return {count[31:AddLowW] + (32 - AddLowW)'(carry), count[AddLowW-1:0]};
  endfunction

  // Event capture, stage 1
  logic [1:0] rtr_valid_s1;
  hit_event_t [1:0] rtr_event_s1;
  logic [1:0] pa_valid_s1;
  hit_event_t [1:0] pa_event_s1;
  logic [NumUplinks-1:0] trunc_valid_s1;
  trunc_count_t [NumUplinks-1:0] trunc_s1;
  logic [NumLinks-1:0] timeout_s1;

  // Increments, stages 2 and 3
  link_incs_t incs[NumLinks];
  logic [PairIncW-1:0] pair_sum[2];
  logic [NumUplinks-1:0] lane_match[NumLinks];
  link_incs_t incs_s2[NumLinks];
  link_net_t net[NumLinks];
  link_net_t net_s3[NumLinks];
  link_counts_t counters_q[NumLinks];
  link_carries_t carries_q[NumLinks];
  link_highs_t highs_next[NumLinks];
  split_sum_t placed_sum_q[NumLinks];
  split_sum_t truncated_sum_q[NumLinks];
  logic [31:0] placed_stepped[NumLinks];
  logic [31:0] truncated_stepped[NumLinks];

  // Link snapshot
  logic [LinkW-1:0] link_select_q;
  link_counters_t snap_counters_q;
  logic snap_placed_carry_q;
  logic snap_truncated_carry_q;
  rx_counters_t snap_rx_q;
  logic [LinkW-1:0] snap_link;

  // Register the events
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rtr_valid_s1 <= '0;
      pa_valid_s1 <= '0;
      trunc_valid_s1 <= '0;
      timeout_s1 <= '0;
    end else begin
      rtr_valid_s1 <= rtr_mon_valid;
      pa_valid_s1 <= pa_mon_valid;
      trunc_valid_s1 <= fmt_mon_trunc_valid;
      timeout_s1 <= wm_mon_timeout;
    end
  end

  always_ff @(posedge clk) begin
    rtr_event_s1 <= rtr_mon_event;
    pa_event_s1 <= pa_mon_event;
    trunc_s1 <= fmt_mon_trunc;
  end

  assign links_stats_timeout = timeout_s1;

  // Add lane counts in pairs once for all links. The upper byte is added for both carries out
  // of the lower byte, because the sum then fans out to every link.
  for (genvar pair = 0; pair < 2; pair++) begin : g_pair_sum
    logic [8:0] low;
    logic [PairIncW-9:0] high_plain;
    logic [PairIncW-9:0] high_carry;

    assign low = 9'(trunc_s1[2*pair].hits[7:0]) + 9'(trunc_s1[2*pair+1].hits[7:0]);
    assign high_plain = (PairIncW - 8)'(trunc_s1[2*pair].hits[ChainHitsW-1:8]) +
        (PairIncW - 8)'(trunc_s1[2*pair+1].hits[ChainHitsW-1:8]);
    assign high_carry = (PairIncW - 8)'(trunc_s1[2*pair].hits[ChainHitsW-1:8]) +
        (PairIncW - 8)'(trunc_s1[2*pair+1].hits[ChainHitsW-1:8]) + 1'b1;
    assign pair_sum[pair] = {low[8] ? high_carry : high_plain, low[7:0]};
  end

  // Sort the events by link
  always_comb begin
    for (int link = 0; link < NumLinks; link++) begin
      incs[link] = '0;
      incs[link].timeout = timeout_s1[link];
      for (int port = 0; port < 2; port++) begin
        if (rtr_valid_s1[port] && rtr_event_s1[port].link == LinkW'(link)) begin
          case (rtr_event_s1[port].outcome)
            DROP_STALE: incs[link].stale = incs[link].stale + 1'b1;
            DROP_MASKED: incs[link].masked = incs[link].masked + 1'b1;
            DROP_TRUNCATED: incs[link].truncated = incs[link].truncated + 1'b1;
            DROP_PRERUN: incs[link].prerun = incs[link].prerun + 1'b1;
            default: begin
            end
          endcase
        end
        if (pa_valid_s1[port] && pa_event_s1[port].link == LinkW'(link)) begin
          case (pa_event_s1[port].outcome)
            DROP_NONE: incs[link].placed = incs[link].placed + 1'b1;
            DROP_TRUNCATED: incs[link].truncated = incs[link].truncated + 1'b1;
            default: begin
            end
          endcase
        end
      end
      for (int lane = 0; lane < NumUplinks; lane++) begin
        lane_match[link][lane] = trunc_valid_s1[lane] && trunc_s1[lane].link == LinkW'(link);
      end

      // Pick the pair's sum or one lane, so the link compare does not feed an adder
      for (int pair = 0; pair < 2; pair++) begin
        unique case (lane_match[link][2*pair+:2])
          2'b11: incs[link].discarded[pair] = pair_sum[pair];
          2'b01: incs[link].discarded[pair] = PairIncW'(trunc_s1[2*pair].hits);
          2'b10: incs[link].discarded[pair] = PairIncW'(trunc_s1[2*pair+1].hits);
          default: incs[link].discarded[pair] = '0;
        endcase
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int link = 0; link < NumLinks; link++) begin
        incs_s2[link] <= '0;
      end
    end else begin
      incs_s2 <= incs;
    end
  end

  // Net the placed and truncated counts in a stage of its own, so the counter stage stays a
  // two-input add. The other counts wait beside them, so a snapshot sees every count of a
  // cycle together.
  always_comb begin
    for (int link = 0; link < NumLinks; link++) begin
      net[link].stale = incs_s2[link].stale;
      net[link].masked = incs_s2[link].masked;
      net[link].prerun = incs_s2[link].prerun;
      net[link].timeout = incs_s2[link].timeout;
      net[link].truncated = TruncIncW'(incs_s2[link].truncated) +
          TruncIncW'(incs_s2[link].discarded[0]) + TruncIncW'(incs_s2[link].discarded[1]);
      net[link].placed_delta = (TruncIncW + 1)'(incs_s2[link].placed) -
          (TruncIncW + 1)'(incs_s2[link].discarded[0]) -
          (TruncIncW + 1)'(incs_s2[link].discarded[1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int link = 0; link < NumLinks; link++) begin
        net_s3[link] <= '0;
      end
    end else begin
      net_s3 <= net;
    end
  end

  // Add the increments
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int link = 0; link < NumLinks; link++) begin
        counters_q[link] <= '0;
        carries_q[link] <= '0;
        placed_sum_q[link] <= '{
            count: '0,
            carry: 1'b0,
            step_up: 1'b0,
            step_down: 1'b0,
            high_up: AddHighW'(1),
            high_down: '1
        };
        truncated_sum_q[link] <= '{
            count: '0,
            carry: 1'b0,
            step_up: 1'b0,
            step_down: 1'b0,
            high_up: AddHighW'(1),
            high_down: '1
        };
      end
    end else begin
      for (int link = 0; link < NumLinks; link++) begin
        // Move hits of a truncated slice from placed to truncated, where they were counted first
        placed_sum_q[link] <= add_split(placed_sum_q[link], net_s3[link].placed_delta);
        {carries_q[link].stale, counters_q[link].stale[AddLowW-1:0]} <= add_low(
            counters_q[link].stale[AddLowW-1:0], net_s3[link].stale
        );
        {carries_q[link].masked, counters_q[link].masked[AddLowW-1:0]} <= add_low(
            counters_q[link].masked[AddLowW-1:0], net_s3[link].masked
        );
        truncated_sum_q[link] <= add_split(truncated_sum_q[link], {1'b0, net_s3[link].truncated});
        {carries_q[link].prerun, counters_q[link].prerun[AddLowW-1:0]} <= add_low(
            counters_q[link].prerun[AddLowW-1:0], net_s3[link].prerun
        );
        {carries_q[link].timeouts, counters_q[link].timeouts[AddLowW-1:0]} <= add_low(
            counters_q[link].timeouts[AddLowW-1:0], EventIncW'(net_s3[link].timeout)
        );
        counters_q[link].stale[31:AddLowW] <= highs_next[link].stale;
        counters_q[link].masked[31:AddLowW] <= highs_next[link].masked;
        counters_q[link].prerun[31:AddLowW] <= highs_next[link].prerun;
        counters_q[link].timeouts[31:AddLowW] <= highs_next[link].timeouts;
      end
    end
  end

  // Add the pending carries of the small counters. The sums load the upper bits and also
  // feed the snapshot, which then needs no adder behind the link select.
  always_comb begin
    for (int link = 0; link < NumLinks; link++) begin
      highs_next[link].stale = counters_q[link].stale[31:AddLowW] +
          (32 - AddLowW)'(carries_q[link].stale);
      highs_next[link].masked = counters_q[link].masked[31:AddLowW] +
          (32 - AddLowW)'(carries_q[link].masked);
      highs_next[link].prerun = counters_q[link].prerun[31:AddLowW] +
          (32 - AddLowW)'(carries_q[link].prerun);
      highs_next[link].timeouts = counters_q[link].timeouts[31:AddLowW] +
          (32 - AddLowW)'(carries_q[link].timeouts);
    end
  end

  // Step the upper bits of every link ahead of the link select
  always_comb begin
    for (int link = 0; link < NumLinks; link++) begin
      placed_stepped[link] = take_step(
        placed_sum_q[link].count,
        placed_sum_q[link].step_up,
        placed_sum_q[link].step_down,
        placed_sum_q[link].high_up,
        placed_sum_q[link].high_down
      );
      truncated_stepped[link] = take_step(
        truncated_sum_q[link].count,
        truncated_sum_q[link].step_up,
        truncated_sum_q[link].step_down,
        truncated_sum_q[link].high_up,
        truncated_sum_q[link].high_down
      );
    end
  end

  // Pick the snapshot's link. The snapshot loads only on a write with a strobe set, so the
  // strobe of byte 0 alone tells the written link from the held one. This keeps the address
  // decode off the link select, which fans out to every counter bit.
  assign snap_link = mon_links_select_strobe ? mon_links_select_wdata : link_select_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_select_q <= '0;
    end else if (mon_links_select_write) begin
      link_select_q <= mon_links_select_wdata;
    end
  end

  // Take a link snapshot. The pending carries of placed and truncated are held beside it and
  // added at its output, so no adder follows the link select.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_counters_q <= '0;
      snap_placed_carry_q <= 1'b0;
      snap_truncated_carry_q <= 1'b0;
      snap_rx_q <= '0;
    end else if (mon_links_snapshot_take) begin
      if (32'(snap_link) < NumLinks) begin
        snap_counters_q.placed <= placed_stepped[snap_link];
        snap_placed_carry_q <= placed_sum_q[snap_link].carry;
        snap_counters_q.stale <= {
          highs_next[snap_link].stale, counters_q[snap_link].stale[AddLowW-1:0]
        };
        snap_counters_q.masked <= {
          highs_next[snap_link].masked, counters_q[snap_link].masked[AddLowW-1:0]
        };
        snap_counters_q.truncated <= truncated_stepped[snap_link];
        snap_truncated_carry_q <= truncated_sum_q[snap_link].carry;
        snap_counters_q.prerun <= {
          highs_next[snap_link].prerun, counters_q[snap_link].prerun[AddLowW-1:0]
        };
        snap_counters_q.timeouts <= {
          highs_next[snap_link].timeouts, counters_q[snap_link].timeouts[AddLowW-1:0]
        };
        snap_rx_q <= rx_mon_counters[snap_link];
      end else begin
        snap_counters_q <= '0;
        snap_placed_carry_q <= 1'b0;
        snap_truncated_carry_q <= 1'b0;
        snap_rx_q <= '0;
      end
    end
  end

  assign links_mon_select = link_select_q;
  assign links_mon_snap_placed = add_carry(snap_counters_q.placed, snap_placed_carry_q);
  assign links_mon_snap_stale = snap_counters_q.stale;
  assign links_mon_snap_masked = snap_counters_q.masked;
  assign links_mon_snap_truncated = add_carry(snap_counters_q.truncated, snap_truncated_carry_q);
  assign links_mon_snap_prerun = snap_counters_q.prerun;
  assign links_mon_snap_timeouts = snap_counters_q.timeouts;
  assign links_mon_snap_rx = snap_rx_q;

endmodule
