// fakeregfile_128x64 simulation model

module fakeregfile_128x64 (
    input logic wclk,
    input logic wen_in,
    input logic [6:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in,
    input logic rclk,
    input logic ren_in,
    input logic [6:0] raddr_in,
    output logic [63:0] rdata_out
);

  // Unknown controls are left to the wrapper's checker, so the model also reads into the
  // equivalence proofs, whose front end takes no $isunknown or $error
  logic [63:0] mem[128];

  // Write the bits the mask selects
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Drive X after a cycle without a read, and for a read of the word written on the same edge,
  // so a wrapper can rely on neither. The write port is sampled here, which holds only while
  // both clocks are one net, as every wrapper connects them.
  always_ff @(posedge rclk) begin
    if (ren_in && !(wen_in && waddr_in == raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
