// Validation checker

module bw_config_validate_sva
  import bw_pkg::*;
#(
    parameter int unsigned RemainW = 17,
    parameter int unsigned AccW = 20
) (
    input logic clk,
    input logic rst_n,
    input cfg_set_t cfg_val_set,
    input logic [15:0] cfg_val_trig_latency,
    input logic held_read,
    input logic high_read,
    input logic [RemainW-1:0] held_ticks_q,
    input logic [AccW-1:0] high_reserve_q,
    input logic product_step,
    input logic multiplier_bit,
    input logic [AccW-1:0] multiplicand_q,
    input logic [AccW-1:0] partial_q
);

  // The free-running sums are current when a step reads them
  a_held_ticks_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    held_read |-> held_ticks_q == RemainW'(cfg_val_trig_latency) +
        RemainW'(cfg_val_set.trigger_before) + RemainW'(cfg_val_set.trigger_after))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_high_reserve_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    high_read |-> high_reserve_q == AccW'(cfg_val_set.high) + AccW'(ReadyQueueDepth))
  else bw_sva_pkg::fail($sformatf("%m"));

  // Each product step adds the partial product of its multiplier bit
  a_partial_current :
  assert property (@(posedge clk) disable iff (!rst_n)
    product_step |-> partial_q == (multiplier_bit ? multiplicand_q : '0))
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_config_validate bw_config_validate_sva #(
    .RemainW(RemainW),
    .AccW(AccW)
) u_bw_config_validate_sva (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_val_set(cfg_val_set),
    .cfg_val_trig_latency(cfg_val_trig_latency),
    .held_read(step_q == VAL_SLOTS),
    .high_read(step_q == VAL_BOUNDARIES),
    .held_ticks_q(held_ticks_q),
    .high_reserve_q(high_reserve_q),
    .product_step(step_q == VAL_LINK_PAGES || step_q == VAL_WINDOW_PAGES ||
                  step_q == VAL_HEADROOM || step_q == VAL_RETAINED),
    .multiplier_bit(multiplier_q[0]),
    .multiplicand_q(multiplicand_q),
    .partial_q(partial_q)
);
