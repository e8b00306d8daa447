// Uplink register slice with XOFF gate

module bw_uplink_sched_slice
  import bw_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Lane side
    input logic in_valid,
    input logic [BeatW-1:0] in_data,
    input logic in_last,
    output logic in_ready,

    // Uplink side
    output logic out_valid,
    output logic [BeatW-1:0] out_data,
    output logic out_last,
    input logic out_ready,
    input logic us_slice_xoff_s1
);

  localparam int unsigned BeatSlots = 2;

  logic skid_valid_q;
  logic head_q;
  logic [BeatSlots-1:0][BeatW-1:0] slot_data_q;
  logic [BeatSlots-1:0] slot_last_q;
  logic in_fire;
  logic out_load;
  logic out_from_skid;
  logic out_from_input;

  assign in_ready = !skid_valid_q;
  assign in_fire = in_valid && in_ready;

  // Present a new beat only while XOFF is low. A presented beat still waits for its handshake.
  assign out_load = !us_slice_xoff_s1 && (!out_valid || out_ready);
  assign out_from_skid = out_load && skid_valid_q;
  assign out_from_input = out_load && !skid_valid_q && in_fire;

  // Output valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (out_load) begin
      out_valid <= skid_valid_q || in_fire;
    end else if (out_ready) begin
      out_valid <= 1'b0;
    end
  end

  // Turn the head to the other slot with each beat presented
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head_q <= 1'b0;
    end else if (out_from_skid || out_from_input) begin
      head_q <= !head_q;
    end
  end

  // Skid valid
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
    end else if (out_from_skid) begin
      skid_valid_q <= 1'b0;
    end else if (in_fire && !out_from_input) begin
      skid_valid_q <= 1'b1;
    end
  end

  // Write the spare slot from the lane in every cycle that the skid is empty, taken or not. The
  // uplink ready then reaches only the valid flags and the head, not the 65 flops of a beat.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_last_q <= '0;
    end else if (!skid_valid_q) begin
      slot_last_q[!head_q] <= in_last;
    end
  end

  always_ff @(posedge clk) begin
    if (!skid_valid_q) begin
      slot_data_q[!head_q] <= in_data;
    end
  end

  // Uplink beat
  assign out_data = slot_data_q[head_q];
  assign out_last = slot_last_q[head_q];

endmodule
