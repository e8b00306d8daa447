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

  logic [63:0] mem[128];

  // Write the bits the mask selects
  always_ff @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      $error("fakeregfile_128x64: unknown write control (wen_in %b, waddr_in %h)", wen_in,
             waddr_in);
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Drive X after a cycle without a read, and for a read of the word written on the same edge,
  // so a wrapper can rely on neither. The write port is sampled here, which holds only while
  // both clocks are one net, as every wrapper connects them.
  always_ff @(posedge rclk) begin
    if ($isunknown(ren_in) || (ren_in && $isunknown(raddr_in))) begin
      $error("fakeregfile_128x64: unknown read control (ren_in %b, raddr_in %h)", ren_in, raddr_in);
      rdata_out <= 'x;
    end else if (ren_in && wen_in && waddr_in == raddr_in) begin
      rdata_out <= 'x;
    end else if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
