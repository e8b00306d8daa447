// Formatter beat stage checker

module bw_formatter_emit_sva (
    input logic clk,
    input logic rst_n,
    input logic trailer_fire,
    input logic ev_total_carry_q,
    input logic beat_s1_load,
    input logic s1_ready,
    input logic page_pop,
    input logic ev_page_pop,
    input logic emit_fmt_page_pop
);

  // The event hit count has taken its last carry when the trailer is built
  a_total_settled :
  assert property (@(posedge clk) disable iff (!rst_n) trailer_fire |-> !ev_total_carry_q)
  else bw_sva_pkg::fail($sformatf("%m"));

  // A beat is only generated while its stage can take it
  a_load_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) beat_s1_load |-> s1_ready)
  else bw_sva_pkg::fail($sformatf("%m"));

  // The early form of the page pop matches the pops of the slice and event paths
  a_page_pop_form :
  assert property (@(posedge clk) disable iff (!rst_n)
      emit_fmt_page_pop == (page_pop || ev_page_pop))
  else bw_sva_pkg::fail($sformatf("%m"));

endmodule

bind bw_formatter_emit bw_formatter_emit_sva u_bw_formatter_emit_sva (
    .clk(clk),
    .rst_n(rst_n),
    .trailer_fire(trailer_fire),
    .ev_total_carry_q(ev_total_carry_q),
    .beat_s1_load(beat_s1_load),
    .s1_ready(s1_ready),
    .page_pop(page_pop),
    .ev_page_pop(ev_page_pop),
    .emit_fmt_page_pop(emit_fmt_page_pop)
);
