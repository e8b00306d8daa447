// Uplink scheduler

module bw_uplink_sched
  import bw_pkg::*;
(

    input logic clk,
    input logic rst_n,

    // Records in dispatch order
    input  logic st_us_rec_valid,
    input  rec_t st_us_rec,
    output logic us_st_rec_ready,

    // Lane records
    output logic [NumUplinks-1:0] us_fmt_start_valid,
    output rec_t us_fmt_rec,
    input logic [NumUplinks-1:0] fmt_us_idle,
    input logic [NumUplinks-1:0] fmt_us_tvalid,
    input logic [NumUplinks-1:0][BeatW-1:0] fmt_us_tdata,
    input logic [NumUplinks-1:0] fmt_us_tlast,
    output logic [NumUplinks-1:0] us_fmt_tready,

    // AXI4-Stream uplinks
    output logic [NumUplinks-1:0][BeatW-1:0] up_tdata,
    output logic [NumUplinks-1:0] up_tvalid,
    output logic [NumUplinks-1:0] up_tlast,
    input logic [NumUplinks-1:0] up_tready,
    input logic [NumUplinks-1:0] up_xoff,

    // Last beat of a record taken by the back end, for the latency measure
    output logic [NumUplinks-1:0] us_st_last_beat
);

  logic local_rst_n;

  // Register the core reset inside the unit
  bw_reset_stage u_reset_stage (
      .clk(clk),
      .rst_n(rst_n),
      .rst_stage_n(local_rst_n)
  );

  logic [NumUplinks-1:0] xoff_q;
  logic [NumUplinks-1:0] uplink_enabled;
  logic [NumUplinks-1:0] lane_eligible;
  logic [NumUplinks-1:0] lane_choice;

  // Sample XOFF
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      xoff_q <= '0;
    end else begin
      xoff_q <= up_xoff;
    end
  end

  // Lanes open to this record
  always_comb begin
    for (int lane = 0; lane < NumUplinks; lane++) begin
      uplink_enabled[lane] = (UplinkW + 1)'(lane) < st_us_rec.uplinks;
    end
  end

  assign lane_eligible = uplink_enabled & fmt_us_idle & ~xoff_q;

  // Pick the lowest eligible lane
  assign lane_choice = lane_eligible & (~lane_eligible + 1'b1);

  assign us_st_rec_ready = lane_eligible != '0;
  assign us_fmt_start_valid = st_us_rec_valid ? lane_choice : '0;
  assign us_fmt_rec = st_us_rec;

  assign us_st_last_beat = up_tvalid & up_tready & up_tlast;

  // One register slice per uplink
  for (genvar uplink = 0; uplink < NumUplinks; uplink++) begin : g_uplink
    bw_uplink_sched_slice u_slice (
        .clk(clk),
        .rst_n(local_rst_n),
        .in_valid(fmt_us_tvalid[uplink]),
        .in_data(fmt_us_tdata[uplink]),
        .in_last(fmt_us_tlast[uplink]),
        .in_ready(us_fmt_tready[uplink]),
        .out_valid(up_tvalid[uplink]),
        .out_data(up_tdata[uplink]),
        .out_last(up_tlast[uplink]),
        .out_ready(up_tready[uplink]),
        .us_slice_xoff_s1(xoff_q[uplink])
    );
  end

endmodule
