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

  logic skid_valid_q;
  logic [BeatW-1:0] skid_data_q;
  logic skid_last_q;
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

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
    end else if (out_load) begin
      out_valid <= skid_valid_q || in_fire;
    end else if (out_ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_last <= 1'b0;
    end else if (out_from_skid) begin
      out_last <= skid_last_q;
    end else if (out_from_input) begin
      out_last <= in_last;
    end
  end

  always_ff @(posedge clk) begin
    if (out_from_skid) begin
      out_data <= skid_data_q;
    end else if (out_from_input) begin
      out_data <= in_data;
    end
  end

  // Skid register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
    end else if (out_from_skid) begin
      skid_valid_q <= 1'b0;
    end else if (in_fire && !out_from_input) begin
      skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_last_q <= 1'b0;
    end else if (in_fire && !out_from_input) begin
      skid_last_q <= in_last;
    end
  end

  always_ff @(posedge clk) begin
    if (in_fire && !out_from_input) begin
      skid_data_q <= in_data;
    end
  end

endmodule
