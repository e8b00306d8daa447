// Uplink scheduler checker

module bw_uplink_sched_sva
  import bw_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic st_us_rec_valid,
    input logic [UplinkW:0] st_us_rec_uplinks,
    input logic us_st_rec_ready,
    input logic [NumUplinks-1:0] us_fmt_start_valid,
    input logic [NumUplinks-1:0] fmt_us_idle,
    input logic [NumUplinks-1:0] fmt_us_tvalid,
    input logic [NumUplinks-1:0][BeatW-1:0] fmt_us_tdata,
    input logic [NumUplinks-1:0] fmt_us_tlast,
    input logic [NumUplinks-1:0] us_fmt_tready,
    input logic [NumUplinks-1:0][BeatW-1:0] up_tdata,
    input logic [NumUplinks-1:0] up_tvalid,
    input logic [NumUplinks-1:0] up_tlast,
    input logic [NumUplinks-1:0] up_tready,
    input logic [NumUplinks-1:0] up_xoff,
    input logic [NumUplinks-1:0] xoff_q
);

  localparam int unsigned XoffMaxBeats = 3;
  localparam int unsigned SliceBeats = 2;

  logic [NumUplinks-1:0] up_fire;
  logic [NumUplinks-1:0] lane_eligible;
  logic [NumUplinks-1:0] xoff_seen_q;
  logic [NumUplinks-1:0][2:0] xoff_beats_q;
  logic [NumUplinks-1:0] lane_busy_q;
  logic [NumUplinks-1:0] lane_fire;
  logic [NumUplinks-1:0][1:0] held_count_q;
  logic [NumUplinks-1:0][SliceBeats-1:0][BeatW:0] held_beat_q;

  assign up_fire = up_tvalid & up_tready;
  assign lane_fire = fmt_us_tvalid & us_fmt_tready;

  always_comb begin
    for (int lane = 0; lane < NumUplinks; lane++) begin
      lane_eligible[lane] = fmt_us_idle[lane] && !xoff_q[lane] && (UplinkW + 1)'(lane) < st_us_rec_uplinks;
    end
  end

  // Count beats taken while XOFF stays high
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xoff_seen_q  <= '0;
      xoff_beats_q <= '0;
    end else begin
      xoff_seen_q <= up_xoff;
      for (int uplink = 0; uplink < NumUplinks; uplink++) begin
        if (!xoff_seen_q[uplink]) begin
          xoff_beats_q[uplink] <= '0;
        end else if (up_fire[uplink] && xoff_beats_q[uplink] != 3'd7) begin
          xoff_beats_q[uplink] <= xoff_beats_q[uplink] + 1'b1;
        end
      end
    end
  end

  // Track lane ownership from start to last beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_busy_q <= '0;
    end else begin
      for (int lane = 0; lane < NumUplinks; lane++) begin
        if (us_fmt_start_valid[lane]) begin
          lane_busy_q[lane] <= 1'b1;
        end else if (fmt_us_tvalid[lane] && us_fmt_tready[lane] && fmt_us_tlast[lane]) begin
          lane_busy_q[lane] <= 1'b0;
        end
      end
    end
  end

  // Keep the beats taken from each lane and not yet taken by the uplink, oldest first
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_count_q <= '0;
      held_beat_q  <= '0;
    end else begin
      for (int uplink = 0; uplink < NumUplinks; uplink++) begin
        unique case ({lane_fire[uplink], up_fire[uplink]})
          2'b10: begin
            held_count_q[uplink] <= held_count_q[uplink] + 1'b1;
            if (held_count_q[uplink] < 2'(SliceBeats)) begin
              held_beat_q[uplink][held_count_q[uplink]] <=
                  {fmt_us_tlast[uplink], fmt_us_tdata[uplink]};
            end
          end
          2'b01: begin
            held_count_q[uplink] <= held_count_q[uplink] - 1'b1;
            held_beat_q[uplink][0] <= held_beat_q[uplink][1];
          end
          2'b11: begin
            if (held_count_q[uplink] == 2'd1) begin
              held_beat_q[uplink][0] <= {fmt_us_tlast[uplink], fmt_us_tdata[uplink]};
            end else begin
              held_beat_q[uplink][0] <= held_beat_q[uplink][1];
              held_beat_q[uplink][1] <= {fmt_us_tlast[uplink], fmt_us_tdata[uplink]};
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // Assignment
  a_start_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(us_fmt_start_valid))
  else bw_sva_pkg::fail($sformatf("%m"));

  a_start_with_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      us_fmt_start_valid != '0 |-> st_us_rec_valid && us_st_rec_ready)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_accept_when_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
      st_us_rec_valid && lane_eligible != '0 |-> us_st_rec_ready)
  else bw_sva_pkg::fail($sformatf("%m"));

  a_lowest_eligible :
  assert property (@(posedge clk) disable iff (!rst_n)
      us_fmt_start_valid != '0 |->
      (us_fmt_start_valid & lane_eligible) != '0 &&
      ((us_fmt_start_valid - 1'b1) & lane_eligible) == '0)
  else bw_sva_pkg::fail($sformatf("%m"));

  for (genvar uplink = 0; uplink < NumUplinks; uplink++) begin : g_uplink
    // One record per lane
    a_one_record :
    assert property (@(posedge clk) disable iff (!rst_n)
        us_fmt_start_valid[uplink] |-> !lane_busy_q[uplink])
    else bw_sva_pkg::fail($sformatf("%m"));

    // AXI4-Stream rules
    a_tvalid_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        up_tvalid[uplink] && !up_tready[uplink] |=>
        up_tvalid[uplink] && $stable(
        up_tdata[uplink]
    ) && $stable(
        up_tlast[uplink]
    ))
    else bw_sva_pkg::fail($sformatf("%m"));

    // Skip the first edge of a reset, which a random start reaches before any asynchronous clear
    a_no_tvalid_in_reset :
    assert property (@(posedge clk) !rst_n ##1 !rst_n |-> !up_tvalid[uplink])
    else bw_sva_pkg::fail($sformatf("%m"));

    // Register slice: at most two beats held, each presented once, in order and unchanged
    a_slice_depth :
    assert property (@(posedge clk) disable iff (!rst_n) held_count_q[uplink] <= 2'(SliceBeats))
    else bw_sva_pkg::fail($sformatf("%m"));

    a_slice_beat :
    assert property (@(posedge clk) disable iff (!rst_n)
        up_tvalid[uplink] |->
        held_count_q[uplink] != '0 &&
        {up_tlast[uplink], up_tdata[uplink]} == held_beat_q[uplink][0])
    else bw_sva_pkg::fail($sformatf("%m"));

    // Only XOFF keeps a held beat off the uplink
    a_slice_presents :
    assert property (@(posedge clk) disable iff (!rst_n)
        !up_tvalid[uplink] && held_count_q[uplink] != '0 |-> $past(
        xoff_q[uplink]
    ))
    else bw_sva_pkg::fail($sformatf("%m"));

    // XOFF response
    a_xoff_bound :
    assert property (@(posedge clk) disable iff (!rst_n) xoff_beats_q[uplink] <= 3'(XoffMaxBeats))
    else bw_sva_pkg::fail($sformatf("%m"));
  end

endmodule

bind bw_uplink_sched bw_uplink_sched_sva u_uplink_sched_sva (
    .clk(clk),
    .rst_n(local_rst_n),
    .st_us_rec_valid(st_us_rec_valid),
    .st_us_rec_uplinks(st_us_rec.uplinks),
    .us_st_rec_ready(us_st_rec_ready),
    .us_fmt_start_valid(us_fmt_start_valid),
    .fmt_us_idle(fmt_us_idle),
    .fmt_us_tvalid(fmt_us_tvalid),
    .fmt_us_tdata(fmt_us_tdata),
    .fmt_us_tlast(fmt_us_tlast),
    .us_fmt_tready(us_fmt_tready),
    .up_tdata(up_tdata),
    .up_tvalid(up_tvalid),
    .up_tlast(up_tlast),
    .up_tready(up_tready),
    .up_xoff(up_xoff),
    .xoff_q(xoff_q)
);
