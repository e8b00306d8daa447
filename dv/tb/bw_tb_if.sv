// Testbench interfaces

interface bw_phy_if (
    input logic clk
);
  import bw_pkg::*;

  logic [NumLinks-1:0] valid;
  logic [NumLinks-1:0][31:0] data;
  logic [NumLinks-1:0] ctrl;
  logic [NumLinks-1:0] hold;
endinterface

interface bw_uplink_if (
    input logic clk
);
  import bw_pkg::*;

  logic [NumUplinks-1:0][BeatW-1:0] tdata;
  logic [NumUplinks-1:0] tvalid;
  logic [NumUplinks-1:0] tlast;
  logic [NumUplinks-1:0] tready;
  logic [NumUplinks-1:0] xoff;
endinterface

interface bw_timing_if (
    input logic clk
);
  import bw_pkg::*;

  logic valid;
  logic kind;
  logic [TimestampW-1:0] timestamp;
endinterface

interface bw_apb_if (
    input logic pclk
);
  logic presetn;
  logic [11:0] paddr;
  logic psel;
  logic penable;
  logic pwrite;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
endinterface

interface bw_ctl_if (
    input logic clk
);
  logic rst_n;
endinterface
