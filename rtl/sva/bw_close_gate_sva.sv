// Window-depth close gate checker

module bw_close_gate_sva
  import bw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic open_take,
    input win_open_t open_slice,
    input logic close_fire,
    input logic close_by_depth,
    input link_mask_t crowded,
    input logic [NumLinks-1:0] head_valid,
    input rx_item_t [NumLinks-1:0] head_item
);

  localparam int unsigned Entries = NumSlots;
  localparam int unsigned IndexW = $clog2(Entries);
  localparam int unsigned HistoryCycles = 3;

  // Ends of the slices the slice table holds open, oldest first
  tick_time_t [Entries-1:0] end_q;
  logic [IndexW-1:0] first_q;
  logic [IndexW-1:0] next_q;
  logic [IndexW:0] count_q;
  tick_time_t oldest_end;

  // Crowded links two cycles back and heads three cycles back
  link_mask_t [1:0] crowded_history;
  logic [HistoryCycles-1:0][NumLinks-1:0] valid_history;
  tick_time_t [HistoryCycles-1:0][NumLinks-1:0] time_history;
  logic [HistoryCycles-1:0] alive_history;
  link_mask_t guarded;

  // Follow the open slices from the opens the router takes and the closes the table decides. A
  // close waits while an open is offered, so every slice it can close has been taken.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_q <= '0;
      next_q  <= '0;
      count_q <= '0;
    end else begin
      if (open_take) begin
        end_q[next_q] <= open_slice.start + TimeW'(open_slice.ticks);
        next_q <= next_q + 1'b1;
      end
      if (close_fire) begin
        first_q <= first_q + 1'b1;
      end
      count_q <= count_q + (IndexW + 1)'(open_take) - (IndexW + 1)'(close_fire);
    end
  end

  assign oldest_end = end_q[first_q];

  // Keep the history the gate acts on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive_history <= '0;
      crowded_history <= '0;
      valid_history <= '0;
    end else begin
      alive_history <= {alive_history[HistoryCycles-2:0], 1'b1};
      crowded_history <= {crowded_history[0], crowded};
      valid_history <= {valid_history[HistoryCycles-2:0], head_valid};
    end
  end

  always_ff @(posedge clk) begin
    for (int link = 0; link < NumLinks; link++) begin
      time_history[0][link] <= head_item[link].tick_time;
    end
    for (int age = 1; age < HistoryCycles; age++) begin
      time_history[age] <= time_history[age-1];
    end
  end

  // Links whose head, three cycles ago, lay before the end of the slice the table closes now,
  // while admission reported them crowded two cycles ago
  always_comb begin
    for (int link = 0; link < NumLinks; link++) begin
      guarded[link] = crowded_history[1][link] && valid_history[HistoryCycles-1][link] &&
          time_history[HistoryCycles-1][link] < oldest_end;
    end
  end

  // Close only slices that are open
  a_close_of_open_slice :
  assert property (@(posedge clk) disable iff (!rst_n) close_fire |-> count_q != '0)
  else bw_sva_pkg::fail($sformatf("%m"));

  // Close no slice by window depth under a crowded live link's head. The router's gate looks at
  // the three oldest slices of its own copy, which is at most two closes behind the table.
  a_depth_close_gated :
  assert property (@(posedge clk) disable iff (!rst_n)
    close_fire && close_by_depth && (&alive_history) |-> guarded == '0)
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_tsb_top bw_close_gate_sva u_close_gate_sva (
    .clk(clk),
    .rst_n(core_rst_n),
    .open_take(st_rtr_open_valid && rtr_st_open_ready),
    .open_slice(st_rtr_open),
    .close_fire(u_slice_table.close_fire),
    .close_by_depth(u_slice_table.close_by_depth),
    .crowded(adm_rtr_crowded),
    .head_valid(u_hit_router.u_heads.head_valid_q),
    .head_item(u_hit_router.u_heads.head_item_q)
);
