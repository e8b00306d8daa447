// Uplink record order checker

module bw_uplink_order_sva
  import bw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic st_run_start,
    input logic [NumUplinks-1:0] us_fmt_start_valid,
    input rec_t us_fmt_rec,
    input logic [NumUplinks-1:0][BeatW-1:0] up_tdata,
    input logic [NumUplinks-1:0] up_tvalid,
    input logic [NumUplinks-1:0] up_tlast,
    input logic [NumUplinks-1:0] up_tready
);

  logic [NumUplinks-1:0] up_fire;
  logic [NumUplinks-1:0] record_first_q;
  logic [NumUplinks-1:0] record_event;
  logic [NumUplinks-1:0][1:0] id_known_q;
  logic [NumUplinks-1:0][1:0][SliceIdW-1:0] last_id_q;
  logic [NumUplinks-1:0] start_seen_q;
  slice_id_t [NumUplinks-1:0] start_last_q;

  assign up_fire = up_tvalid & up_tready;

  // Take the record type from H0 of a first beat
  always_comb begin
    for (int uplink = 0; uplink < NumUplinks; uplink++) begin
      record_event[uplink] = (up_tdata[uplink][27:24] == 4'd1);
    end
  end

  // Track beat position within each record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_first_q <= '1;
    end else begin
      for (int uplink = 0; uplink < NumUplinks; uplink++) begin
        if (up_fire[uplink]) begin
          record_first_q[uplink] <= up_tlast[uplink];
        end
      end
    end
  end

  // Forget the last IDs at every run start, because FIRST_SLICE_ID is free and event IDs
  // restart at zero. Every record of a stopped run has started before the next START is acted on.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      id_known_q <= '0;
      last_id_q  <= '0;
    end else if (st_run_start) begin
      id_known_q <= '0;
    end else begin
      for (int uplink = 0; uplink < NumUplinks; uplink++) begin
        if (up_fire[uplink] && record_first_q[uplink]) begin
          id_known_q[uplink][record_event[uplink]] <= 1'b1;
          last_id_q[uplink][record_event[uplink]]  <= up_tdata[uplink][63:32];
        end
      end
    end
  end

  // Keep the slice ID of the last slice record started on each lane in this run
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_seen_q <= '0;
      start_last_q <= '0;
    end else if (st_run_start) begin
      start_seen_q <= '0;
    end else begin
      for (int lane = 0; lane < NumUplinks; lane++) begin
        if (us_fmt_start_valid[lane] && !us_fmt_rec.is_event) begin
          start_seen_q[lane] <= 1'b1;
          start_last_q[lane] <= us_fmt_rec.slice_id;
        end
      end
    end
  end

  for (genvar uplink = 0; uplink < NumUplinks; uplink++) begin : g_uplink
    // Slice records reach each lane in rising ID order within a run
    a_start_rising :
    assert property (@(posedge clk) disable iff (!rst_n)
        us_fmt_start_valid[uplink] && !us_fmt_rec.is_event && start_seen_q[uplink] |->
        $signed(
        us_fmt_rec.slice_id - start_last_q[uplink]
    ) > 0)
    else bw_sva_pkg::fail($sformatf("%m"));

    // Rising slice IDs and rising event IDs on each uplink within a run
    a_id_rising :
    assert property (@(posedge clk) disable iff (!rst_n)
        up_fire[uplink] && record_first_q[uplink] && id_known_q[uplink][record_event[uplink]] |->
        $signed(
        up_tdata[uplink][63:32] - last_id_q[uplink][record_event[uplink]]
    ) > 0)
    else bw_sva_pkg::fail($sformatf("%m"));
  end

endmodule

bind bw_tsb_top bw_uplink_order_sva u_uplink_order_sva (
    .clk(clk),
    .rst_n(core_rst_n),
    .st_run_start(st_wm_run_start),
    .us_fmt_start_valid(us_fmt_start_valid),
    .us_fmt_rec(us_fmt_rec),
    .up_tdata(up_tdata),
    .up_tvalid(up_tvalid),
    .up_tlast(up_tlast),
    .up_tready(up_tready)
);
