// First-word fall-through FIFO

module bw_fifo #(
    parameter  int unsigned WIDTH    = 32,
    parameter  int unsigned DEPTH    = 4,
    parameter  bit          HEAD_REG = 1'b0,
    localparam int unsigned CountW   = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Write side
    input logic in_valid,
    output logic in_ready,
    input logic [WIDTH-1:0] in_data,

    // Read side
    output logic out_valid,
    input logic out_ready,
    output logic [WIDTH-1:0] out_data,

    output logic [CountW-1:0] count
);

  localparam int unsigned PtrW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam logic [PtrW-1:0] LastPtr = PtrW'(DEPTH - 1);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic push;
  logic pop;

  assign in_ready = count_q != CountW'(DEPTH);
  assign out_valid = count_q != '0;
  assign push = in_valid && in_ready;
  assign pop = out_valid && out_ready;

  // Store entries
  always_ff @(posedge clk) begin
    if (push) begin
      mem[wr_ptr_q] <= in_data;
    end
  end

  // Advance pointers
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (push) begin
      wr_ptr_q <= (wr_ptr_q == LastPtr) ? '0 : wr_ptr_q + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
    end else if (pop) begin
      rd_ptr_q <= (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;
    end
  end

  // Track occupancy
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (push != pop) begin
      count_q <= push ? count_q + 1'b1 : count_q - 1'b1;
    end
  end

  // Keep a copy of the oldest entry in a register when asked, so the read side sees no select.
  // The ring itself is unchanged, and the copy loads the entry behind the head on a pop.
  if (HEAD_REG) begin : g_head
    logic [ PtrW-1:0] rd_next;
    logic [WIDTH-1:0] head_q;

    assign rd_next = (rd_ptr_q == LastPtr) ? '0 : rd_ptr_q + 1'b1;

    always_ff @(posedge clk) begin
      if (count_q == '0 || pop) begin
        head_q <= (count_q <= CountW'(1)) ? in_data : mem[rd_next];
      end
    end

    assign out_data = head_q;
  end else begin : g_ring
    assign out_data = mem[rd_ptr_q];
  end

  assign count = count_q;

endmodule
