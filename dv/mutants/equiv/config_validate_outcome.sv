// Validation outcome miter

module equiv_miter
  import bw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input cfg_set_t set,
    input logic [15:0] trig_latency
);

  logic gold_done;
  logic gate_done;
  reason_e gold_reason;
  reason_e gate_reason;

  bw_config_validate gold (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_val_start(start),
      .cfg_val_set(set),
      .cfg_val_trig_latency(trig_latency),
      .val_cfg_done(gold_done),
      .val_cfg_reason(gold_reason)
  );

  bw_config_validate_mutant gate (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_val_start(start),
      .cfg_val_set(set),
      .cfg_val_trig_latency(trig_latency),
      .val_cfg_done(gate_done),
      .val_cfg_reason(gate_reason)
  );

  logic started_q = 1'b0;
  (* keep *) logic first_cycle;
  logic busy_q;
  logic gold_busy_q;
  logic gate_busy_q;
  reason_e gold_result_q;
  reason_e gate_result_q;
  cfg_set_t set_q;
  logic [15:0] trig_latency_q;

  // Track one validation at a time in each copy
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    set_q <= set;
    trig_latency_q <= trig_latency;
    if (!rst_n) begin
      gold_busy_q <= 1'b0;
      gate_busy_q <= 1'b0;
    end else if (start) begin
      gold_busy_q <= 1'b1;
      gate_busy_q <= 1'b1;
    end else begin
      if (gold_done) begin
        gold_busy_q   <= 1'b0;
        gold_result_q <= gold_reason;
      end
      if (gate_done) begin
        gate_busy_q   <= 1'b0;
        gate_result_q <= gate_reason;
      end
    end
  end

  assign busy_q = gold_busy_q || gate_busy_q;
  assign first_cycle = !started_q;

  // Drive the validator as the configuration block does. Reset is applied in the first cycle
  // only, because a reset in the middle of a run leaves the registers without reset unequal.
  always_comb begin
    if (!started_q) assume (!rst_n);
    if (started_q) assume (rst_n);
    if (busy_q) assume (!start);
    if (busy_q) assume (set == set_q && trig_latency == trig_latency_q);
  end

  // Compare the outcome, allowing the mutant to finish one cycle early
  always_comb begin
    if (started_q && rst_n) begin
      assert (!gold_done || gold_busy_q);
      assert (!gate_done || gate_busy_q);
      assert (!(gold_busy_q && !gate_busy_q) || gold_done);
      assert (!(gate_busy_q && !gold_busy_q) || gate_done);
      assert (!(gold_done && !gate_busy_q) || gold_reason == gate_result_q);
      assert (!(gate_done && !gold_busy_q) || gate_reason == gold_result_q);
      assert (!(gold_done && gate_done) || gold_reason == gate_reason);
    end
  end

  // Relate the copies for induction. They hold equal state until the mutant leaves the held
  // count one cycle early, pass through one cycle with the original still counting, and from
  // then on the original repeats the state the mutant had one cycle before.
  localparam logic [11:0] StepIdle = 12'd1 << 0;
  localparam logic [11:0] StepRange = 12'd1 << 1;
  localparam logic [11:0] StepHeld = 12'd1 << 9;
  localparam logic [11:0] StepRetained = 12'd1 << 10;
  localparam logic [11:0] StepCheckRetained = 12'd1 << 11;

`define EQUIV_LOADS(copy) \
    {copy.step_q, copy.multiplier_load_q, copy.multiplicand_load_q, copy.partial_load_q, \
     copy.acc_load_q, copy.result_load_q}
`define EQUIV_STATE_NO_STEP(copy) \
    {copy.bit_q, copy.multiplier_q, copy.multiplicand_q, copy.partial_q, copy.acc_q, copy.links_q, \
     copy.link_pages_q, copy.window_pages_q, copy.boundaries_q, copy.boundary_ticks_q, \
     copy.remain_q, copy.held_more_q, copy.done_q, copy.reason_q}
`define EQUIV_STATE(copy) {`EQUIV_LOADS(copy), `EQUIV_STATE_NO_STEP(copy)}

  localparam int unsigned StateW = 187;

  logic [StateW-1:0] gate_state_q;
  logic gate_busy_prev_q;
  logic same;
  logic passing;
  logic lagging;

  always_ff @(posedge clk) begin
    gate_state_q <= `EQUIV_STATE(gate);
    gate_busy_prev_q <= gate_busy_q;
  end

  assign same = `EQUIV_STATE(gold) == `EQUIV_STATE(gate) && gold_busy_q == gate_busy_q;
  assign passing = gold.step_q == StepHeld && gate.step_q == StepRetained &&
      gold.remain_q < 17'(set.slice_ticks) && gold_busy_q && gate_busy_q &&
      `EQUIV_STATE_NO_STEP(gold) == `EQUIV_STATE_NO_STEP(gate);
  assign lagging = `EQUIV_STATE(gold) == gate_state_q && gold_busy_q == gate_busy_prev_q &&
      (gold.step_q == StepRetained || gold.step_q == StepCheckRetained || gold.step_q == StepIdle);

  // Tie each copy's load flags and held flag to its step
`define EQUIV_COPY(copy) \
    begin \
      assert ($countones(copy.step_q) == 1); \
      assert ($countones(copy.bit_q) == 1); \
      assert (copy.multiplier_load_q[5] == copy.step_q.range); \
      assert (copy.multiplicand_load_q == {copy.multiplier_load_q[5:2], copy.multiplier_load_q[0]}); \
      assert (copy.partial_load_q == copy.multiplicand_load_q); \
      assert (copy.acc_load_q == copy.multiplicand_load_q); \
      assert (copy.multiplier_load_q[4] == ((copy.step_q.link_pages && !copy.mul_last) || \
              copy.step_q.window_pages || copy.step_q.headroom || copy.step_q.retained)); \
      assert (copy.multiplier_load_q[3] == (copy.step_q.link_pages && copy.mul_last)); \
      assert (copy.multiplier_load_q[2] == copy.step_q.boundaries); \
      assert (copy.multiplier_load_q[1] == copy.step_q.slots); \
      assert (copy.multiplier_load_q[0] == copy.step_q.held); \
      assert (copy.result_load_q == {copy.multiplier_load_q[3], \
              copy.step_q.window_pages && copy.mul_last, copy.step_q.check_window, \
              copy.multiplier_load_q[2:0]}); \
      if (!(copy.step_q.link_pages || copy.step_q.window_pages || copy.step_q.headroom || \
            copy.step_q.retained)) assert (copy.bit_q == 5'd1); \
      if (copy.step_q.held) assert (copy.held_more_q == (copy.remain_q >= 17'(set.slice_ticks))); \
      if (copy.step_q.slots || copy.step_q.held) assert (copy.held_limit_q == \
          6'd32 - 6'(set.depth) - 6'(set.uplinks)); \
      if (copy.step_q.check_window) assert (copy.low_high_q == (set.low >= set.high)); \
    end

  always_comb begin
    if (started_q && rst_n) begin
      assert (gold_busy_q == (gold.step_q != StepIdle || gold.done_q));
      assert (gate_busy_q == (gate.step_q != StepIdle || gate.done_q));
      assert (same || passing || lagging);
      assert (gold.latency_before_q == gate.latency_before_q);
      assert (gold.held_ticks_q == gate.held_ticks_q);
      assert (gold.high_reserve_q == gate.high_reserve_q);
      assert (gold.held_limit_q == gate.held_limit_q);
      assert (gold.low_high_q == gate.low_high_q);
      `EQUIV_COPY(gold)
      `EQUIV_COPY(gate)
      if (gold.step_q != StepIdle && gold.step_q != StepRange) assert (gold.range_ok);
      if (gate.step_q != StepIdle && gate.step_q != StepRange) assert (gate.range_ok);
    end
  end

endmodule
