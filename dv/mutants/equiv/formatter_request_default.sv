// Formatter lane miter for the request default

module equiv_miter
  import bw_pkg::*;
  import bw_formatter_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic us_fmt_start_valid,
    input rec_t us_fmt_rec,
    input logic bm_fmt_req_ready,
    input logic bm_fmt_rsp_valid,
    input rd_rsp_t bm_fmt_rsp,
    input logic bm_fmt_final_valid,
    input chain_final_t bm_fmt_final,
    input logic st_fmt_done_valid,
    input slice_done_t st_fmt_done,
    input slot_view_t st_fmt_view,
    input logic us_fmt_tready
);

  // Outputs of both copies
  typedef struct packed {
    logic idle;
    logic req_valid;
    rd_req_t req;
    slot_t view_slot;
    logic tvalid;
    logic [BeatW-1:0] tdata;
    logic tlast;
    logic done_valid;
    lane_done_t done;
    logic trunc_valid;
    trunc_count_t trunc;
  } lane_out_t;

  lane_out_t gold_out;
  lane_out_t gate_out;

  bw_formatter gold (
      .clk                (clk),
      .rst_n              (rst_n),
      .us_fmt_start_valid (us_fmt_start_valid),
      .us_fmt_rec         (us_fmt_rec),
      .fmt_us_idle        (gold_out.idle),
      .fmt_bm_req_valid   (gold_out.req_valid),
      .fmt_bm_req         (gold_out.req),
      .bm_fmt_req_ready   (bm_fmt_req_ready),
      .bm_fmt_rsp_valid   (bm_fmt_rsp_valid),
      .bm_fmt_rsp         (bm_fmt_rsp),
      .bm_fmt_final_valid (bm_fmt_final_valid),
      .bm_fmt_final       (bm_fmt_final),
      .st_fmt_done_valid  (st_fmt_done_valid),
      .st_fmt_done        (st_fmt_done),
      .fmt_st_view_slot   (gold_out.view_slot),
      .st_fmt_view        (st_fmt_view),
      .fmt_us_tvalid      (gold_out.tvalid),
      .fmt_us_tdata       (gold_out.tdata),
      .fmt_us_tlast       (gold_out.tlast),
      .us_fmt_tready      (us_fmt_tready),
      .fmt_st_done_valid  (gold_out.done_valid),
      .fmt_st_done        (gold_out.done),
      .fmt_mon_trunc_valid(gold_out.trunc_valid),
      .fmt_mon_trunc      (gold_out.trunc)
  );

  bw_formatter_mutant gate (
      .clk                (clk),
      .rst_n              (rst_n),
      .us_fmt_start_valid (us_fmt_start_valid),
      .us_fmt_rec         (us_fmt_rec),
      .fmt_us_idle        (gate_out.idle),
      .fmt_bm_req_valid   (gate_out.req_valid),
      .fmt_bm_req         (gate_out.req),
      .bm_fmt_req_ready   (bm_fmt_req_ready),
      .bm_fmt_rsp_valid   (bm_fmt_rsp_valid),
      .bm_fmt_rsp         (bm_fmt_rsp),
      .bm_fmt_final_valid (bm_fmt_final_valid),
      .bm_fmt_final       (bm_fmt_final),
      .st_fmt_done_valid  (st_fmt_done_valid),
      .st_fmt_done        (st_fmt_done),
      .fmt_st_view_slot   (gate_out.view_slot),
      .st_fmt_view        (st_fmt_view),
      .fmt_us_tvalid      (gate_out.tvalid),
      .fmt_us_tdata       (gate_out.tdata),
      .fmt_us_tlast       (gate_out.tlast),
      .us_fmt_tready      (us_fmt_tready),
      .fmt_st_done_valid  (gate_out.done_valid),
      .fmt_st_done        (gate_out.done),
      .fmt_mon_trunc_valid(gate_out.trunc_valid),
      .fmt_mon_trunc      (gate_out.trunc)
  );

  logic started_q = 1'b0;
  (* keep *) logic first_cycle;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  // Start the request registers, which have no reset, equal in both copies
  assign first_cycle = !started_q;

  always_comb begin
    if (!started_q) assume (!rst_n);
  end

  // Compare every output in every cycle. The buffer manager reads the page number of a request
  // only for a page read, so it is compared only there.
  always_comb begin
    if (started_q && rst_n) begin
      assert (gold_out.idle == gate_out.idle);
      assert (gold_out.req_valid == gate_out.req_valid);
      assert (gold_out.req.kind == gate_out.req.kind);
      assert (gold_out.req.slot == gate_out.req.slot);
      assert (gold_out.req.link == gate_out.req.link);
      assert (gold_out.req.kind != RD_PAGE || gold_out.req.page == gate_out.req.page);
      assert (gold_out.view_slot == gate_out.view_slot);
      assert (gold_out.tvalid == gate_out.tvalid);
      assert (gold_out.tdata == gate_out.tdata);
      assert (gold_out.tlast == gate_out.tlast);
      assert (gold_out.done_valid == gate_out.done_valid);
      assert (gold_out.done == gate_out.done);
      assert (gold_out.trunc_valid == gate_out.trunc_valid);
      assert (gold_out.trunc == gate_out.trunc);
    end
  end

  // Bound the difference to the page number of a descriptor read, in the presented request and
  // in the spare one. These registers have no reset and load the same values during one, so the
  // bound holds in reset too.
  always_comb begin
    if (started_q) begin
      assert (gold.fmt_bm_req.kind == gate.fmt_bm_req.kind);
      assert (gold.fmt_bm_req.slot == gate.fmt_bm_req.slot);
      assert (gold.fmt_bm_req.link == gate.fmt_bm_req.link);
      assert (gold.fmt_bm_req.kind != RD_PAGE || gold.fmt_bm_req.page == gate.fmt_bm_req.page);
      assert (gold.req_spare_q.kind == gate.req_spare_q.kind);
      assert (gold.req_spare_q.slot == gate.req_spare_q.slot);
      assert (gold.req_spare_q.link == gate.req_spare_q.link);
      assert (gold.req_spare_q.kind != RD_PAGE || gold.req_spare_q.page == gate.req_spare_q.page);
    end
  end

endmodule
