// Buffer input register

module bw_buffer_mgr_input #(
    parameter  int unsigned WIDTH   = 32,
    localparam int unsigned Entries = 2
) (
    input logic clk,
    input logic rst_n,
    input logic ready_rst_n,

    // Port side
    input logic in_valid,
    input logic [WIDTH-1:0] in_data,
    output logic in_ready,

    // Unit side
    output logic out_valid,
    output logic [WIDTH-1:0] out_data,
    input logic out_ready,

    // Both entries and the read pointer, for a unit that selects after its own logic
    output logic [Entries-1:0][WIDTH-1:0] out_entries,
    output logic out_index
);

  logic [WIDTH-1:0] entry_q[Entries];
  logic write_index_q;
  logic read_index_q;
  logic [1:0] count_q;
  logic [1:0] count_next;
  logic ready_q;
  logic push;
  logic pop;

  assign push = in_valid && ready_q;
  assign pop = out_ready && count_q != '0;
  assign count_next = count_q + 2'(push) - 2'(pop);

  // Store the port word as it arrives
  always_ff @(posedge clk) begin
    if (push) begin
      entry_q[write_index_q] <= in_data;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_index_q <= 1'b0;
      read_index_q <= 1'b0;
      count_q <= '0;
    end else begin
      if (push) begin
        write_index_q <= !write_index_q;
      end
      if (pop) begin
        read_index_q <= !read_index_q;
      end
      count_q <= count_next;
    end
  end

  // Clear ready with the stage ahead of the unit reset. It then rises on the edge that ends
  // the unit reset, so the port can transfer in the first cycle after reset and never during it.
  always_ff @(posedge clk or negedge ready_rst_n) begin
    if (!ready_rst_n) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= count_next != 2'(Entries);
    end
  end

  assign in_ready  = ready_q;
  assign out_valid = count_q != '0;
  assign out_data  = entry_q[read_index_q];

  for (genvar entry = 0; entry < Entries; entry++) begin : g_out_entries
    assign out_entries[entry] = entry_q[entry];
  end

  assign out_index = read_index_q;

endmodule
