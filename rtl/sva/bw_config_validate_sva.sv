// Validation checker

module bw_config_validate_sva
  import bw_pkg::*;
#(
    parameter int unsigned StepW = 12,
    parameter int unsigned MulBits = 5,
    parameter int unsigned HeldW = 5,
    parameter int unsigned RemainW = 17,
    parameter int unsigned AccW = 20
) (
    input logic clk,
    input logic rst_n,
    input cfg_set_t cfg_val_set,
    input logic [15:0] cfg_val_trig_latency,

    // Steps and their load copies
    input logic [StepW-1:0] step_q,
    input logic [MulBits-1:0] bit_q,
    input logic step_range,
    input logic step_check_window,
    input logic step_boundaries,
    input logic step_slots,
    input logic step_held,
    input logic product_step,
    input logic link_last,
    input logic window_last,
    input logic [5:0] multiplier_load_q,
    input logic [4:0] multiplicand_load_q,
    input logic [4:0] partial_load_q,
    input logic [4:0] acc_load_q,
    input logic [5:0] result_load_q,

    // Values formed ahead of their step
    input logic [RemainW-1:0] held_ticks_q,
    input logic [AccW-1:0] high_reserve_q,
    input logic [HeldW:0] held_limit_q,
    input logic low_high_q,
    input logic [RemainW-1:0] remain_q,
    input logic held_more_q,
    input logic multiplier_bit,
    input logic [AccW-1:0] multiplicand_q,
    input logic [AccW-1:0] partial_q,
    input logic [AccW-1:0] acc_q,
    input logic [AccW-1:0] acc_next
);

  logic operand_shift;

  assign operand_shift = product_step && !link_last;

  // One step and one product bit at a time
  a_step_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(step_q))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_bit_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(bit_q))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_bit_first_between_products :
  assert property (@(posedge clk) disable iff (!rst_n) !product_step |-> bit_q == MulBits'(1))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Every copy of the loads follows the step
  a_multiplier_loads :
  assert property (@(posedge clk) disable iff (!rst_n)
    multiplier_load_q == {step_range, operand_shift, link_last, step_boundaries, step_slots,
        step_held})
  else bw_sva_pkg::fail($sformatf("%m"));

  a_multiplicand_loads :
  assert property (@(posedge clk) disable iff (!rst_n)
    multiplicand_load_q == {step_range, operand_shift, link_last, step_boundaries, step_held})
  else bw_sva_pkg::fail($sformatf("%m"));

  a_partial_loads :
  assert property (@(posedge clk) disable iff (!rst_n)
    partial_load_q == {step_range, operand_shift, link_last, step_boundaries, step_held})
  else bw_sva_pkg::fail($sformatf("%m"));

  a_acc_loads :
  assert property (@(posedge clk) disable iff (!rst_n)
    acc_load_q == {step_range, operand_shift, link_last, step_boundaries, step_held})
  else bw_sva_pkg::fail($sformatf("%m"));

  a_result_loads :
  assert property (@(posedge clk) disable iff (!rst_n)
    result_load_q == {link_last, window_last, step_check_window, step_boundaries, step_slots,
        step_held})
  else bw_sva_pkg::fail($sformatf("%m"));

  // The free-running sums and compares are current when a step reads them
  a_held_ticks_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    step_slots |-> held_ticks_q == RemainW'(cfg_val_trig_latency) +
        RemainW'(cfg_val_set.trigger_before) + RemainW'(cfg_val_set.trigger_after))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_high_reserve_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    step_boundaries |-> high_reserve_q == AccW'(cfg_val_set.high) + AccW'(ReadyQueueDepth))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_held_limit_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    step_slots || step_held |-> held_limit_q == (HeldW + 1)'(NumSlots) -
        (HeldW + 1)'(cfg_val_set.depth) - (HeldW + 1)'(cfg_val_set.uplinks))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_low_high_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    step_check_window |-> low_high_q == (cfg_val_set.low >= cfg_val_set.high))
  else bw_sva_pkg::fail($sformatf("%m"));

  // The held flag formed a cycle ahead matches the count left
  a_held_more_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    step_held |-> held_more_q == (remain_q >= RemainW'(cfg_val_set.slice_ticks)))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Each product step adds the partial product of its multiplier bit
  a_partial_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    product_step |-> partial_q == (multiplier_bit ? multiplicand_q : '0))
  else bw_sva_pkg::fail($sformatf("%m"));

  // The split accumulator adder gives the full sum
  a_acc_sum :
  assert property (@(posedge clk) disable iff (!rst_n) acc_next == acc_q + partial_q)
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_config_validate bw_config_validate_sva #(
    .StepW($bits(step_q)),
    .MulBits(MulBits),
    .HeldW(HeldW),
    .RemainW(RemainW),
    .AccW(AccW)
) u_bw_config_validate_sva (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_val_set(cfg_val_set),
    .cfg_val_trig_latency(cfg_val_trig_latency),
    .step_q(step_q),
    .bit_q(bit_q),
    .step_range(step_q.range),
    .step_check_window(step_q.check_window),
    .step_boundaries(step_q.boundaries),
    .step_slots(step_q.slots),
    .step_held(step_q.held),
    .product_step(step_q.link_pages || step_q.window_pages || step_q.headroom || step_q.retained),
    .link_last(step_q.link_pages && mul_last),
    .window_last(step_q.window_pages && mul_last),
    .multiplier_load_q(multiplier_load_q),
    .multiplicand_load_q(multiplicand_load_q),
    .partial_load_q(partial_load_q),
    .acc_load_q(acc_load_q),
    .result_load_q(result_load_q),
    .held_ticks_q(held_ticks_q),
    .high_reserve_q(high_reserve_q),
    .held_limit_q(held_limit_q),
    .low_high_q(low_high_q),
    .remain_q(remain_q),
    .held_more_q(held_more_q),
    .multiplier_bit(multiplier_q[0]),
    .multiplicand_q(multiplicand_q),
    .partial_q(partial_q),
    .acc_q(acc_q),
    .acc_next(acc_next)
);
