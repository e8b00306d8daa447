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
  localparam logic [3:0] StepIdle = 4'd0;
  localparam logic [3:0] StepRange = 4'd1;
  localparam logic [3:0] StepHeld = 4'd9;
  localparam logic [3:0] StepRetained = 4'd10;
  localparam logic [3:0] StepCheckRetained = 4'd11;

`define EQUIV_STATE(copy) \
    {copy.step_q, copy.bit_q, copy.multiplier_q, copy.multiplicand_q, copy.partial_q, copy.acc_q, copy.links_q, \
     copy.link_pages_q, copy.window_pages_q, copy.boundaries_q, copy.boundary_ticks_q, \
     copy.remain_q, copy.done_q, copy.reason_q}
`define EQUIV_STATE_NO_STEP(copy) \
    {copy.bit_q, copy.multiplier_q, copy.multiplicand_q, copy.partial_q, copy.acc_q, copy.links_q, \
     copy.link_pages_q, copy.window_pages_q, copy.boundaries_q, copy.boundary_ticks_q, \
     copy.remain_q, copy.done_q, copy.reason_q}

  localparam int unsigned StateW = 149;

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

  always_comb begin
    if (started_q && rst_n) begin
      assert (gold_busy_q == (gold.step_q != StepIdle || gold.done_q));
      assert (gate_busy_q == (gate.step_q != StepIdle || gate.done_q));
      assert (same || passing || lagging);
      assert (gold.latency_before_q == gate.latency_before_q);
      assert (gold.held_ticks_q == gate.held_ticks_q);
      assert (gold.high_reserve_q == gate.high_reserve_q);
      if (gold.step_q != StepIdle && gold.step_q != StepRange) assert (gold.range_ok);
      if (gate.step_q != StepIdle && gate.step_q != StepRange) assert (gate.range_ok);
    end
  end

endmodule
