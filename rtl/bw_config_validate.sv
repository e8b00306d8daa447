// Parameter set validation

module bw_config_validate
  import bw_pkg::*;
#(
    localparam int unsigned BoundaryW = 3
) (
    input logic clk,
    input logic rst_n,

    // Set under test, stable while busy
    input logic cfg_val_start,
    input cfg_set_t cfg_val_set,
    input logic [15:0] cfg_val_trig_latency,

    // Validation outcome
    output logic val_cfg_done,
    output reason_e val_cfg_reason,

    // Slice boundaries that 80 ticks can cross, held until the next start
    output logic [BoundaryW-1:0] val_cfg_boundaries
);

  localparam int unsigned AccW = 20;
  localparam int unsigned MulBits = 5;
  localparam int unsigned MulIndexW = $clog2(MulBits);
  localparam int unsigned CountW = 5;
  localparam int unsigned SlicePagesW = 9;
  localparam int unsigned LinkPagesW = 13;
  localparam int unsigned HeldW = 5;
  localparam int unsigned RemainW = 17;
  localparam int unsigned TotalPages = NumPages;
  localparam int unsigned HoldReactionLastTick = 79;
  localparam int unsigned RxFifoPages = (RxFifoDepth + HitsPerPage - 1) / HitsPerPage;
  localparam int unsigned HoldHitPages = 5;
  localparam int unsigned MaxSlots = NumSlots;

  typedef enum logic [3:0] {
    VAL_IDLE,
    VAL_RANGE,
    VAL_LINK_PAGES,
    VAL_WINDOW_PAGES,
    VAL_CHECK_WINDOW,
    VAL_BOUNDARIES,
    VAL_HEADROOM,
    VAL_CHECK_HEADROOM,
    VAL_SLOTS,
    VAL_HELD,
    VAL_RETAINED,
    VAL_CHECK_RETAINED
  } val_step_e;

  val_step_e step_q;
  logic [MulIndexW-1:0] bit_q;
  logic [MulBits-1:0] multiplier_q;
  logic [AccW-1:0] multiplicand_q;
  logic [AccW-1:0] partial_q;
  logic [AccW-1:0] acc_q;
  logic [AccW-1:0] acc_next;
  logic mul_last;
  logic [CountW-1:0] links_q;
  logic [LinkPagesW-1:0] link_pages_q;
  logic [AccW-1:0] window_pages_q;
  logic [BoundaryW-1:0] boundaries_q;
  logic [SliceTicksW:0] boundary_ticks_q;
  logic [RemainW-1:0] remain_q;
  logic [RemainW-1:0] latency_before_q;
  logic [RemainW-1:0] held_ticks_q;
  logic [AccW-1:0] high_reserve_q;
  logic held_more;
  logic [HeldW:0] held_limit;
  logic done_q;
  reason_e reason_q;

  logic [CountW-1:0] link_count;
  logic [SlicePagesW-1:0] slice_pages;
  logic [AccW-1:0] hold_pages;
  logic unused_policy;
  logic range_ok;
  logic finish;
  reason_e finish_reason;

  assign unused_policy = cfg_val_set.policy;

  // Count links in the mask
  always_comb begin
    link_count = '0;
    for (int link = 0; link < NumLinks; link++) begin
      link_count = link_count + CountW'(cfg_val_set.link_mask[link]);
    end
  end

  // Check every field range
  assign range_ok = (cfg_val_set.slice_ticks >= SliceTicksW'(MinSliceTicks)) &&
      (cfg_val_set.slice_ticks <= SliceTicksW'(MaxSliceTicks)) &&
      (cfg_val_set.depth >= DepthW'(1)) && (cfg_val_set.depth <= DepthW'(MaxDepth)) &&
      (cfg_val_set.link_mask != '0) &&
      ((cfg_val_set.uplinks == 3'd2) || (cfg_val_set.uplinks == 3'd4)) &&
      (cfg_val_set.high <= PageCountW'(TotalPages)) && (cfg_val_set.low != '0);

  // Pages per link for one slice, and for the hold headroom
  assign slice_pages = SlicePagesW'(cfg_val_set.slice_ticks >> 4) + 1'b1;
  assign hold_pages = AccW'(RxFifoPages + HoldHitPages + 1) + AccW'(boundaries_q);

  // Add partial products
  assign acc_next = acc_q + partial_q;
  assign mul_last = (bit_q == MulIndexW'(MulBits - 1));
  assign held_more = remain_q >= RemainW'(cfg_val_set.slice_ticks);

  // Count the slots left for held slices. The difference wraps above 32 when D + U is
  // too large.
  assign held_limit = (HeldW + 1)'(MaxSlots) - (HeldW + 1)'(cfg_val_set.depth) -
      (HeldW + 1)'(cfg_val_set.uplinks);

  // Decide the current step
  always_comb begin
    finish = 1'b0;
    finish_reason = REASON_NONE;
    case (step_q)
      VAL_RANGE: begin
        finish = !range_ok;
        finish_reason = REASON_RANGE;
      end
      VAL_CHECK_WINDOW: begin
        if (window_pages_q >= AccW'(cfg_val_set.low)) begin
          finish = 1'b1;
          finish_reason = REASON_WINDOW_PAGES;
        end else if (cfg_val_set.low >= cfg_val_set.high) begin
          finish = 1'b1;
          finish_reason = REASON_LOW_HIGH;
        end
      end
      VAL_CHECK_HEADROOM: begin
        if (acc_q > AccW'(TotalPages)) begin
          finish = 1'b1;
          finish_reason = REASON_HEADROOM;
        end
      end
      VAL_SLOTS: begin
        if (cfg_val_set.mode == MODE_STREAMING) begin
          finish = 1'b1;
          finish_reason = (held_limit > (HeldW + 1)'(MaxSlots)) ? REASON_SLOTS : REASON_NONE;
        end
      end
      VAL_HELD: begin
        if (held_more && ((HeldW + 1)'(multiplier_q) == held_limit)) begin
          finish = 1'b1;
          finish_reason = REASON_SLOTS;
        end
      end
      VAL_CHECK_RETAINED: begin
        finish = 1'b1;
        if (acc_q >= AccW'(cfg_val_set.low)) begin
          finish_reason = REASON_RETAINED_PAGES;
        end
      end
      default: begin
        finish = 1'b0;
      end
    endcase
  end

  // Step through the checks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= VAL_IDLE;
      bit_q  <= '0;
    end else if (step_q == VAL_IDLE) begin
      if (cfg_val_start) begin
        step_q <= VAL_RANGE;
      end
    end else if (finish) begin
      step_q <= VAL_IDLE;
    end else begin
      case (step_q)
        VAL_RANGE: begin
          step_q <= VAL_LINK_PAGES;
          bit_q  <= '0;
        end
        VAL_LINK_PAGES, VAL_WINDOW_PAGES, VAL_HEADROOM, VAL_RETAINED: begin
          bit_q <= bit_q + 1'b1;
          if (mul_last) begin
            bit_q <= '0;
            case (step_q)
              VAL_LINK_PAGES: step_q <= VAL_WINDOW_PAGES;
              VAL_WINDOW_PAGES: step_q <= VAL_CHECK_WINDOW;
              VAL_HEADROOM: step_q <= VAL_CHECK_HEADROOM;
              default: step_q <= VAL_CHECK_RETAINED;
            endcase
          end
        end
        VAL_CHECK_WINDOW: step_q <= VAL_BOUNDARIES;
        VAL_BOUNDARIES: begin
          if (boundary_ticks_q > (SliceTicksW + 1)'(HoldReactionLastTick)) begin
            step_q <= VAL_HEADROOM;
          end
        end
        VAL_CHECK_HEADROOM: step_q <= VAL_SLOTS;
        VAL_SLOTS: step_q <= VAL_HELD;
        VAL_HELD: begin
          if (remain_q < RemainW'(cfg_val_set.slice_ticks)) begin
            step_q <= VAL_RETAINED;
          end
        end
        default: step_q <= VAL_IDLE;
      endcase
    end
  end

  // Load each product's operands in the step before it, and the accumulator with the terms
  // its check adds, so every check compares one register. The partial product of the next
  // step is formed a step ahead, so the accumulator's adder starts from a register. The
  // multiplier register counts the held slices, because the retained product multiplies by
  // that count.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      multiplier_q <= '0;
      multiplicand_q <= '0;
      partial_q <= '0;
      acc_q <= '0;
    end else begin
      case (step_q)
        VAL_RANGE: begin
          multiplier_q <= MulBits'(link_count);
          multiplicand_q <= AccW'(slice_pages);
          partial_q <= link_count[0] ? AccW'(slice_pages) : '0;
          acc_q <= '0;
        end
        VAL_LINK_PAGES, VAL_WINDOW_PAGES, VAL_HEADROOM, VAL_RETAINED: begin
          multiplier_q <= multiplier_q >> 1;
          multiplicand_q <= multiplicand_q << 1;
          partial_q <= multiplier_q[1] ? multiplicand_q << 1 : '0;
          acc_q <= acc_next;
          if (step_q == VAL_LINK_PAGES && mul_last) begin
            multiplier_q <= MulBits'(cfg_val_set.depth);
            multiplicand_q <= AccW'(LinkPagesW'(acc_next));
            partial_q <= cfg_val_set.depth[0] ? AccW'(LinkPagesW'(acc_next)) : '0;
            acc_q <= AccW'(ReadyQueueDepth);
          end
        end
        VAL_BOUNDARIES: begin
          multiplier_q <= MulBits'(links_q);
          multiplicand_q <= hold_pages;
          partial_q <= links_q[0] ? hold_pages : '0;
          acc_q <= high_reserve_q;
        end
        VAL_SLOTS: begin
          multiplier_q <= MulBits'(2);
        end
        VAL_HELD: begin
          if (held_more) begin
            multiplier_q <= multiplier_q + 1'b1;
          end
          multiplicand_q <= AccW'(link_pages_q);
          partial_q <= (multiplier_q[0] ^ held_more) ? AccW'(link_pages_q) : '0;
          acc_q <= window_pages_q;
        end
        default: begin
        end
      endcase
    end
  end

  // Keep the intermediate results
  always_ff @(posedge clk) begin
    if (step_q == VAL_RANGE) begin
      links_q <= link_count;
    end
  end

  always_ff @(posedge clk) begin
    if (step_q == VAL_LINK_PAGES && mul_last) begin
      link_pages_q <= LinkPagesW'(acc_next);
    end
  end

  // Keep the window pages
  always_ff @(posedge clk) begin
    if (step_q == VAL_WINDOW_PAGES && mul_last) begin
      window_pages_q <= acc_next;
    end
  end

  // Count crossed boundaries
  always_ff @(posedge clk) begin
    if (step_q == VAL_CHECK_WINDOW) begin
      boundaries_q <= BoundaryW'(1);
      boundary_ticks_q <= {1'b0, cfg_val_set.slice_ticks};
    end else if (step_q == VAL_BOUNDARIES &&
                 boundary_ticks_q <= (SliceTicksW + 1)'(HoldReactionLastTick)) begin
      boundaries_q <= boundaries_q + 1'b1;
      boundary_ticks_q <= boundary_ticks_q + (SliceTicksW + 1)'(cfg_val_set.slice_ticks);
    end
  end

  // Add the fixed terms of the set in every cycle, so no adder waits for the step select. The
  // set is stable from the start, and the sums are read many steps later.
  always_ff @(posedge clk) begin
    latency_before_q <= RemainW'(cfg_val_trig_latency) + RemainW'(cfg_val_set.trigger_before);
    held_ticks_q <= latency_before_q + RemainW'(cfg_val_set.trigger_after);
    high_reserve_q <= AccW'(cfg_val_set.high) + AccW'(ReadyQueueDepth);
  end

  // Count held slices by subtraction
  always_ff @(posedge clk) begin
    if (step_q == VAL_SLOTS) begin
      remain_q <= held_ticks_q;
    end else if (step_q == VAL_HELD && held_more) begin
      remain_q <= remain_q - RemainW'(cfg_val_set.slice_ticks);
    end
  end

  // Report the outcome
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q   <= 1'b0;
      reason_q <= REASON_NONE;
    end else begin
      done_q <= (step_q != VAL_IDLE) && finish;
      if ((step_q != VAL_IDLE) && finish) begin
        reason_q <= finish_reason;
      end
    end
  end

  assign val_cfg_done = done_q;
  assign val_cfg_reason = reason_q;
  assign val_cfg_boundaries = boundaries_q;

endmodule
