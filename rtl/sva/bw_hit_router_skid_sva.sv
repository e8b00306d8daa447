// Hit router output buffer checker

module bw_hit_router_skid_sva
  import bw_pkg::*;
  import bw_hit_router_pkg::*;
#(
    parameter int unsigned QueueEntries = SkidEntries - 1
) (
    input logic clk,
    input logic rst_n,

    input logic credit_take,
    input logic credit_return,
    input logic credit_available,
    input logic [RouterLanes-1:0] push_valid,
    input rtr_item_t [RouterLanes-1:0] push_item,
    input logic [RouterLanes-1:0] rtr_pa_valid,
    input rtr_item_t [RouterLanes-1:0] rtr_pa_item,
    input logic pa_rtr_ready,
    input skid_count_t credits,
    input skid_count_t queue_count,
    input logic push_to_queue,
    input logic queue_to_out
);

  localparam int unsigned ShadowEntries = 8;
  localparam int unsigned ShadowW = $clog2(ShadowEntries);

  typedef struct packed {
    logic [RouterLanes-1:0] valid;
    rtr_item_t [RouterLanes-1:0] item;
  } pair_t;

  // Cycles that took a credit and have not yet pushed or given it back
  logic [2:0] promised_q;
  logic push;
  logic out_fire;
  logic [SkidCountW:0] held;

  // Pairs pushed and not yet taken by page assembly, in order
  pair_t shadow_q[ShadowEntries];
  logic [ShadowW-1:0] shadow_read_q;
  logic [ShadowW-1:0] shadow_write_q;
  logic [ShadowW:0] shadow_count_q;
  pair_t shadow_head;

  assign push = |push_valid;
  assign out_fire = (|rtr_pa_valid) && pa_rtr_ready;
  assign held = (SkidCountW + 1)'(queue_count) + (SkidCountW + 1)'(|rtr_pa_valid);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      promised_q <= '0;
    end else begin
      promised_q <= promised_q + 3'(credit_take) - 3'(credit_return) - 3'(push);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_read_q  <= '0;
      shadow_write_q <= '0;
      shadow_count_q <= '0;
    end else begin
      if (push) begin
        shadow_q[shadow_write_q] <= '{valid: push_valid, item: push_item};
        shadow_write_q <= shadow_write_q + 1'b1;
      end
      if (out_fire) begin
        shadow_read_q <= shadow_read_q + 1'b1;
      end
      shadow_count_q <= shadow_count_q + (ShadowW + 1)'(push) - (ShadowW + 1)'(out_fire);
    end
  end

  assign shadow_head = shadow_q[shadow_read_q];

  // Credits
  a_take_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) credit_take |-> credit_available)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_push_promised :
  assert property (@(posedge clk) disable iff (!rst_n)
                   (push || credit_return) |-> promised_q != '0 && !(push && credit_return))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_promises_in_pipeline :
  assert property (@(posedge clk) disable iff (!rst_n) promised_q <= 3'd3)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Every entry is either free with a credit, promised, queued or at the output
  a_credits_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
                   32'(credits) + 32'(promised_q) + 32'(held) == SkidEntries)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Queue bounds
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
                   push_to_queue && !queue_to_out |-> 32'(queue_count) < QueueEntries)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_no_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) queue_to_out |-> queue_count != '0)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Every pushed pair reaches page assembly once, in order and unchanged
  a_shadow_matches_held :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(shadow_count_q) == 32'(held))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_output_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_fire |-> shadow_count_q != '0 && shadow_head.valid == rtr_pa_valid &&
                   (!rtr_pa_valid[0] || shadow_head.item[0] == rtr_pa_item[0]) &&
                   (!rtr_pa_valid[1] || shadow_head.item[1] == rtr_pa_item[1]))
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_hit_router_skid bw_hit_router_skid_sva u_bw_hit_router_skid_sva (
    .clk(clk),
    .rst_n(rst_n),
    .credit_take(rtr_skid_credit_take),
    .credit_return(rtr_skid_credit_return),
    .credit_available(skid_rtr_credit_available),
    .push_valid(rtr_skid_push_valid),
    .push_item(rtr_skid_push_item),
    .rtr_pa_valid(rtr_pa_valid),
    .rtr_pa_item(rtr_pa_item),
    .pa_rtr_ready(pa_rtr_ready),
    .credits(credits_q),
    .queue_count(queue_count_q),
    .push_to_queue(push_to_queue),
    .queue_to_out(queue_to_out)
);
