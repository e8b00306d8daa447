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
  localparam int unsigned AccLowW = 10;
  localparam int unsigned AccHighW = AccW - AccLowW;
  localparam int unsigned MulBits = 5;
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

  // Steps, one flag each
  typedef struct packed {
    logic check_retained;
    logic retained;
    logic held;
    logic slots;
    logic check_headroom;
    logic headroom;
    logic boundaries;
    logic check_window;
    logic window_pages;
    logic link_pages;
    logic range;
    logic idle;
  } val_step_t;

  // Register loads by the step that asks for them
  typedef struct packed {
    logic range;
    logic shift;
    logic link_last;
    logic boundaries;
    logic slots;
    logic held;
  } multiplier_load_t;

  typedef struct packed {
    logic range;
    logic shift;
    logic link_last;
    logic boundaries;
    logic held;
  } operand_load_t;

  typedef struct packed {
    logic link_last;
    logic window_last;
    logic check_window;
    logic boundaries;
    logic slots;
    logic held;
  } result_load_t;

  localparam val_step_t StepIdle = '{idle: 1'b1, default: 1'b0};

  // The step register and each group of loads have their own flops, all loaded from the next
  // step, so no decode drives more than one group. keep stops synthesis from merging the copies.
  (* keep *) val_step_t step_q;
  (* keep *) multiplier_load_t multiplier_load_q;
  (* keep *) operand_load_t multiplicand_load_q;
  (* keep *) operand_load_t partial_load_q;
  (* keep *) operand_load_t acc_load_q;
  (* keep *) result_load_t result_load_q;
  val_step_t step_d;
  multiplier_load_t multiplier_load_d;
  operand_load_t operand_load_d;
  result_load_t result_load_d;
  logic [MulBits-1:0] bit_q;
  logic mul_last;
  logic link_last_d;
  logic window_last_d;
  logic shift_d;

  logic [MulBits-1:0] multiplier_q;
  logic [AccW-1:0] multiplicand_q;
  logic [AccW-1:0] partial_q;
  logic [AccW-1:0] acc_q;
  logic [MulBits-1:0] multiplier_d;
  logic [AccW-1:0] multiplicand_d;
  logic [AccW-1:0] partial_d;
  logic [AccW-1:0] acc_d;
  logic [MulBits-1:0] multiplier_held;
  logic [AccLowW:0] acc_low_sum;
  logic [AccHighW-1:0] acc_high_sum;
  logic [AccHighW-1:0] acc_high_carried;
  logic [AccW-1:0] acc_next;
  logic [LinkPagesW-1:0] link_pages_next;
  logic [CountW-1:0] links_q;
  logic [LinkPagesW-1:0] link_pages_q;
  logic [AccW-1:0] window_pages_q;
  logic [BoundaryW-1:0] boundaries_q;
  logic [SliceTicksW:0] boundary_ticks_q;
  logic [RemainW-1:0] remain_q;
  logic held_more_q;
  logic [RemainW-1:0] latency_before_q;
  logic [RemainW-1:0] held_ticks_q;
  logic [AccW-1:0] high_reserve_q;
  logic [HeldW:0] held_limit_q;
  logic low_high_q;
  logic done_q;
  reason_e reason_q;

  logic [CountW-1:0] link_count;
  logic [SlicePagesW-1:0] slice_pages;
  logic [AccW-1:0] hold_pages;
  logic unused_policy;
  logic range_ok;
  logic window_over;
  logic headroom_over;
  logic streaming;
  logic slots_over;
  logic held_full;
  logic held_done;
  logic retained_over;
  logic boundary_past;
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

  // Add partial products. The upper half is added both with and without the carry of the lower
  // half, and the carry selects one, so the feedback passes a half-width adder.
  assign acc_low_sum = {1'b0, acc_q[AccLowW-1:0]} + {1'b0, partial_q[AccLowW-1:0]};
  assign acc_high_sum = acc_q[AccW-1:AccLowW] + partial_q[AccW-1:AccLowW];
  assign acc_high_carried = acc_q[AccW-1:AccLowW] + partial_q[AccW-1:AccLowW] + 1'b1;
  assign acc_next = {
    acc_low_sum[AccLowW] ? acc_high_carried : acc_high_sum, acc_low_sum[AccLowW-1:0]
  };
  assign link_pages_next = LinkPagesW'(acc_next);
  assign mul_last = bit_q[MulBits-1];

  // Compare for the checks
  assign window_over = window_pages_q >= AccW'(cfg_val_set.low);
  assign headroom_over = acc_q > AccW'(TotalPages);
  assign streaming = cfg_val_set.mode == MODE_STREAMING;
  assign slots_over = held_limit_q > (HeldW + 1)'(MaxSlots);
  assign held_full = held_more_q && ((HeldW + 1)'(multiplier_q) == held_limit_q);
  assign held_done = remain_q < RemainW'(cfg_val_set.slice_ticks);
  assign retained_over = acc_q >= AccW'(cfg_val_set.low);
  assign boundary_past = boundary_ticks_q > (SliceTicksW + 1)'(HoldReactionLastTick);

  // Decide the outcome of the current step
  always_comb begin
    finish = 1'b0;
    finish_reason = REASON_NONE;
    case (1'b1)
      step_q.range: begin
        finish = !range_ok;
        finish_reason = REASON_RANGE;
      end
      step_q.check_window: begin
        if (window_over) begin
          finish = 1'b1;
          finish_reason = REASON_WINDOW_PAGES;
        end else if (low_high_q) begin
          finish = 1'b1;
          finish_reason = REASON_LOW_HIGH;
        end
      end
      step_q.check_headroom: begin
        if (headroom_over) begin
          finish = 1'b1;
          finish_reason = REASON_HEADROOM;
        end
      end
      step_q.slots: begin
        if (streaming) begin
          finish = 1'b1;
          finish_reason = slots_over ? REASON_SLOTS : REASON_NONE;
        end
      end
      step_q.held: begin
        if (held_full) begin
          finish = 1'b1;
          finish_reason = REASON_SLOTS;
        end
      end
      step_q.check_retained: begin
        finish = 1'b1;
        if (retained_over) begin
          finish_reason = REASON_RETAINED_PAGES;
        end
      end
      default: begin
      end
    endcase
  end

  // Form the next step. Each flag takes only the conditions of the steps that lead to it.
  assign step_d.idle = (step_q.idle && !cfg_val_start) || finish;
  assign step_d.range = step_q.idle && cfg_val_start;
  assign step_d.link_pages = (step_q.range && range_ok) || (step_q.link_pages && !mul_last);
  assign step_d.window_pages = (step_q.link_pages && mul_last) ||
      (step_q.window_pages && !mul_last);
  assign step_d.check_window = step_q.window_pages && mul_last;
  assign step_d.boundaries = (step_q.check_window && !window_over && !low_high_q) ||
      (step_q.boundaries && !boundary_past);
  assign step_d.headroom = (step_q.boundaries && boundary_past) || (step_q.headroom && !mul_last);
  assign step_d.check_headroom = step_q.headroom && mul_last;
  assign step_d.slots = step_q.check_headroom && !headroom_over;
  assign step_d.held = (step_q.slots && !streaming) || (step_q.held && !held_full && !held_done);
  assign step_d.retained = (step_q.held && !held_full && held_done) ||
      (step_q.retained && !mul_last);
  assign step_d.check_retained = step_q.retained && mul_last;

  // Form the loads of the next step
  assign link_last_d = step_q.link_pages && bit_q[MulBits-2];
  assign window_last_d = step_q.window_pages && bit_q[MulBits-2];
  assign shift_d = (step_d.link_pages && !link_last_d) || step_d.window_pages || step_d.headroom ||
      step_d.retained;

  assign multiplier_load_d.range = step_d.range;
  assign multiplier_load_d.shift = shift_d;
  assign multiplier_load_d.link_last = link_last_d;
  assign multiplier_load_d.boundaries = step_d.boundaries;
  assign multiplier_load_d.slots = step_d.slots;
  assign multiplier_load_d.held = step_d.held;

  assign operand_load_d.range = step_d.range;
  assign operand_load_d.shift = shift_d;
  assign operand_load_d.link_last = link_last_d;
  assign operand_load_d.boundaries = step_d.boundaries;
  assign operand_load_d.held = step_d.held;

  assign result_load_d.link_last = link_last_d;
  assign result_load_d.window_last = window_last_d;
  assign result_load_d.check_window = step_d.check_window;
  assign result_load_d.boundaries = step_d.boundaries;
  assign result_load_d.slots = step_d.slots;
  assign result_load_d.held = step_d.held;

  // Step through the checks
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_q <= StepIdle;
      multiplier_load_q <= '0;
      multiplicand_load_q <= '0;
      partial_load_q <= '0;
      acc_load_q <= '0;
      result_load_q <= '0;
    end else begin
      step_q <= step_d;
      multiplier_load_q <= multiplier_load_d;
      multiplicand_load_q <= operand_load_d;
      partial_load_q <= operand_load_d;
      acc_load_q <= operand_load_d;
      result_load_q <= result_load_d;
    end
  end

  // Count the bits of a product, one-hot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bit_q <= MulBits'(1);
    end else if (step_q.link_pages || step_q.window_pages || step_q.headroom || step_q.retained) begin
      bit_q <= {bit_q[MulBits-2:0], bit_q[MulBits-1]};
    end
  end

  // Select the operands. Each product's operands are loaded in the step before it, and the
  // accumulator with the terms its check adds, so every check compares one register. The partial
  // product of the next step is formed a step ahead, so the accumulator's adder starts from a
  // register. The multiplier register counts the held slices, because the retained product
  // multiplies by that count.
  assign multiplier_held = held_more_q ? multiplier_q + 1'b1 : multiplier_q;

  assign multiplier_d = ({MulBits{multiplier_load_q.range}} & MulBits'(link_count)) |
      ({MulBits{multiplier_load_q.shift}} & (multiplier_q >> 1)) |
      ({MulBits{multiplier_load_q.link_last}} & MulBits'(cfg_val_set.depth)) |
      ({MulBits{multiplier_load_q.boundaries}} & MulBits'(links_q)) |
      ({MulBits{multiplier_load_q.slots}} & MulBits'(2)) |
      ({MulBits{multiplier_load_q.held}} & multiplier_held);

  assign multiplicand_d = ({AccW{multiplicand_load_q.range}} & AccW'(slice_pages)) |
      ({AccW{multiplicand_load_q.shift}} & (multiplicand_q << 1)) |
      ({AccW{multiplicand_load_q.link_last}} & AccW'(link_pages_next)) |
      ({AccW{multiplicand_load_q.boundaries}} & hold_pages) |
      ({AccW{multiplicand_load_q.held}} & AccW'(link_pages_q));

  assign partial_d = ({AccW{partial_load_q.range && link_count[0]}} & AccW'(slice_pages)) |
      ({AccW{partial_load_q.shift && multiplier_q[1]}} & (multiplicand_q << 1)) |
      ({AccW{partial_load_q.link_last && cfg_val_set.depth[0]}} & AccW'(link_pages_next)) |
      ({AccW{partial_load_q.boundaries && links_q[0]}} & hold_pages) |
      ({AccW{partial_load_q.held && (multiplier_q[0] ^ held_more_q)}} & AccW'(link_pages_q));

  assign acc_d = ({AccW{acc_load_q.shift}} & acc_next) |
      ({AccW{acc_load_q.link_last}} & AccW'(ReadyQueueDepth)) |
      ({AccW{acc_load_q.boundaries}} & high_reserve_q) |
      ({AccW{acc_load_q.held}} & window_pages_q);

  // Load the product registers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      multiplier_q <= '0;
    end else if (multiplier_load_q != '0) begin
      multiplier_q <= multiplier_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      multiplicand_q <= '0;
    end else if (multiplicand_load_q != '0) begin
      multiplicand_q <= multiplicand_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      partial_q <= '0;
    end else if (partial_load_q != '0) begin
      partial_q <= partial_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acc_q <= '0;
    end else if (acc_load_q != '0) begin
      acc_q <= acc_d;
    end
  end

  // Keep the intermediate results
  always_ff @(posedge clk) begin
    if (step_q.range) begin
      links_q <= link_count;
    end
  end

  always_ff @(posedge clk) begin
    if (result_load_q.link_last) begin
      link_pages_q <= link_pages_next;
    end
  end

  // Keep the window pages
  always_ff @(posedge clk) begin
    if (result_load_q.window_last) begin
      window_pages_q <= acc_next;
    end
  end

  // Count crossed boundaries
  always_ff @(posedge clk) begin
    if (result_load_q.check_window) begin
      boundaries_q <= BoundaryW'(1);
      boundary_ticks_q <= {1'b0, cfg_val_set.slice_ticks};
    end else if (result_load_q.boundaries &&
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
    low_high_q <= cfg_val_set.low >= cfg_val_set.high;
  end

  // Count the slots left for held slices. The difference wraps above 32 when D + U is too
  // large.
  always_ff @(posedge clk) begin
    held_limit_q <= (HeldW + 1)'(MaxSlots) - (HeldW + 1)'(cfg_val_set.depth) -
        (HeldW + 1)'(cfg_val_set.uplinks);
  end

  // Count held slices by subtraction
  always_ff @(posedge clk) begin
    if (result_load_q.slots) begin
      remain_q <= held_ticks_q;
    end else if (result_load_q.held && held_more_q) begin
      remain_q <= remain_q - RemainW'(cfg_val_set.slice_ticks);
    end
  end

  // Compare the count left with one slice a cycle ahead, from the value it is loaded with
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_more_q <= 1'b0;
    end else if (result_load_q.slots) begin
      held_more_q <= held_ticks_q >= RemainW'(cfg_val_set.slice_ticks);
    end else if (result_load_q.held && held_more_q) begin
      held_more_q <= remain_q >= RemainW'({cfg_val_set.slice_ticks, 1'b0});
    end
  end

  // Report the outcome
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_q   <= 1'b0;
      reason_q <= REASON_NONE;
    end else begin
      done_q <= finish;
      if (finish) begin
        reason_q <= finish_reason;
      end
    end
  end

  assign val_cfg_done = done_q;
  assign val_cfg_reason = reason_q;
  assign val_cfg_boundaries = boundaries_q;

endmodule
