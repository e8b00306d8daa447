// APB4 bridge

module bw_apb_bridge
  import bw_pkg::*;
(

    // APB side
    input logic pclk,
    input logic presetn,
    input logic [11:0] paddr,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [31:0] pwdata,
    input logic [3:0] pstrb,
    input logic [2:0] pprot,
    output logic [31:0] prdata,
    output logic pready,
    output logic pslverr,

    // Core side
    input logic clk,
    input logic rst_n,
    output logic apb_cfg_req_valid,
    output reg_req_t apb_cfg_req,
    input logic cfg_apb_rsp_valid,
    input reg_rsp_t cfg_apb_rsp
);

  logic local_rst_n;

  // Register the core reset inside the unit
  bw_reset_stage u_reset_stage (
      .clk(clk),
      .rst_n(rst_n),
      .rst_stage_n(local_rst_n)
  );

  localparam int unsigned SyncStages = 2;
  localparam int unsigned AckStages = SyncStages + 1;
  localparam int unsigned ResetWaitCycles = 12;
  localparam int unsigned ResetWaitW = $clog2(ResetWaitCycles + 1);

  typedef enum logic {
    APB_IDLE = 1'b0,
    APB_WAIT = 1'b1
  } apb_state_e;

  // pclk side
  apb_state_e apb_state_q;
  logic apb_access;
  logic apb_start;
  logic apb_core_rst_n;
  logic apb_core_up;
  logic apb_ack;
  logic apb_ack_ready;
  logic [ResetWaitW-1:0] apb_reset_wait_q;
  logic apb_core_down;
  logic apb_refuse;
  logic apb_req_q;
  reg_req_t apb_req_data_q;
  logic apb_ready_q;
  logic apb_error_q;
  logic [31:0] apb_rdata_q;
  logic apb_rsp_error;

  // clk side
  logic core_req;
  logic core_take;
  logic core_busy_q;
  logic core_ack_q;
  logic core_req_valid_q;
  reg_req_t core_req_q;
  logic core_rsp_error_q;
  logic [31:0] core_rsp_rdata_q;

  logic unused_pprot;

  assign unused_pprot = ^pprot;

  // Synchronize core reset into pclk
  bw_reset_sync #(
      .STAGES(SyncStages)
  ) u_core_reset_sync (
      .clk(pclk),
      .arst_n(local_rst_n),
      .rst_n_sync(apb_core_rst_n)
  );

  bw_sync #(
      .WIDTH(1),
      .STAGES(SyncStages),
      .RESET_VALUE(1'b0)
  ) u_core_up_sync (
      .clk(pclk),
      .rst_n(presetn),
      .d(apb_core_rst_n),
      .q(apb_core_up)
  );

  // Bring the acknowledge into pclk. It takes one stage more than the core
  // state, so an acknowledge forced by a core reset is never seen before
  // apb_core_up has fallen, and that answer takes its error from apb_core_up.
  bw_sync #(
      .WIDTH(1),
      .STAGES(AckStages),
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .clk(pclk),
      .rst_n(presetn),
      .d(core_ack_q),
      .q(apb_ack)
  );

  // Wait after presetn until the acknowledge has refilled its synchronizer,
  // which takes one stage more than apb_core_up
  bw_sync #(
      .WIDTH(1),
      .STAGES(AckStages),
      .RESET_VALUE(1'b0)
  ) u_ack_ready_sync (
      .clk(pclk),
      .rst_n(presetn),
      .d(1'b1),
      .q(apb_ack_ready)
  );

  // Start an access
  assign apb_access = psel && penable && !apb_ready_q;
  assign apb_start = (apb_state_q == APB_IDLE) && apb_access && apb_core_up && apb_ack_ready &&
      !apb_req_q && !apb_ack;

  // Refuse an access once the core has been seen in reset for ResetWaitCycles. The
  // wait lets an access that starts just after the core reset ends be served once
  // the reset state has crossed into pclk, instead of being refused.
  assign apb_core_down = (apb_state_q == APB_IDLE) && apb_access && !apb_core_up;
  assign apb_refuse = apb_core_down && (apb_reset_wait_q == ResetWaitW'(ResetWaitCycles));

  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      apb_reset_wait_q <= '0;
    end else if (!apb_core_down || apb_refuse) begin
      apb_reset_wait_q <= '0;
    end else begin
      apb_reset_wait_q <= apb_reset_wait_q + 1'b1;
    end
  end

  // Follow the bus while no request is open. The enable depends on neither
  // reset, so a presetn that falls as an access starts cannot load part of it.
  always_ff @(posedge pclk) begin
    if (psel && !apb_req_q) begin
      apb_req_data_q.write <= pwrite;
      apb_req_data_q.addr  <= paddr;
      apb_req_data_q.wdata <= pwdata;
      apb_req_data_q.strb  <= pwrite ? pstrb : 4'b0000;
    end
  end

  // The request line is reset with the core only. A pclk reset therefore never
  // cuts it short, and the core can neither miss nor repeat a request.
  always_ff @(posedge pclk or negedge apb_core_rst_n) begin
    if (!apb_core_rst_n) begin
      apb_req_q <= 1'b0;
    end else if (apb_start) begin
      apb_req_q <= 1'b1;
    end else if (apb_ack) begin
      apb_req_q <= 1'b0;
    end
  end

  // Form the error of the answer
  assign apb_rsp_error = core_rsp_error_q || !apb_core_up;

  // Sequence the APB response
  always_ff @(posedge pclk or negedge presetn) begin
    if (!presetn) begin
      apb_state_q <= APB_IDLE;
      apb_ready_q <= 1'b0;
      apb_error_q <= 1'b0;
      apb_rdata_q <= '0;
    end else begin
      apb_ready_q <= 1'b0;
      apb_error_q <= 1'b0;
      apb_rdata_q <= '0;
      case (apb_state_q)
        APB_IDLE: begin
          if (apb_refuse) begin
            apb_ready_q <= 1'b1;
            apb_error_q <= 1'b1;
          end else if (apb_start) begin
            apb_state_q <= APB_WAIT;
          end
        end
        default: begin
          if (apb_ack || !apb_core_up) begin
            apb_state_q <= APB_IDLE;
            apb_ready_q <= 1'b1;
            apb_error_q <= apb_rsp_error;
            apb_rdata_q <= (apb_rsp_error || apb_req_data_q.write) ? '0 : core_rsp_rdata_q;
          end
        end
      endcase
    end
  end

  assign pready  = apb_ready_q;
  assign pslverr = apb_error_q;
  assign prdata  = apb_rdata_q;

  // Bring the request into clk
  bw_sync #(
      .WIDTH(1),
      .STAGES(SyncStages),
      .RESET_VALUE(1'b0)
  ) u_req_sync (
      .clk(clk),
      .rst_n(local_rst_n),
      .d(apb_req_q),
      .q(core_req)
  );

  // Take a new request
  assign core_take = core_req && !core_ack_q && !core_busy_q;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      core_req_valid_q <= 1'b0;
    end else begin
      core_req_valid_q <= core_take;
    end
  end

  always_ff @(posedge clk) begin
    if (core_take) begin
      core_req_q <= apb_req_data_q;
    end
  end

  // Acknowledge the response. Reset leaves the acknowledge high, which ends
  // an access cut off by a core reset.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      core_busy_q <= 1'b0;
      core_ack_q  <= 1'b1;
    end else if (core_take) begin
      core_busy_q <= 1'b1;
    end else if (core_busy_q && cfg_apb_rsp_valid) begin
      core_busy_q <= 1'b0;
      core_ack_q  <= 1'b1;
    end else if (core_ack_q && !core_req) begin
      core_ack_q <= 1'b0;
    end
  end

  // Hold the response. It has no reset because pclk may be capturing it when
  // rst_n falls, and the error of a reset reaches pclk through apb_core_up.
  always_ff @(posedge clk) begin
    if (core_busy_q && cfg_apb_rsp_valid) begin
      core_rsp_error_q <= cfg_apb_rsp.error;
      core_rsp_rdata_q <= cfg_apb_rsp.rdata;
    end
  end

  assign apb_cfg_req_valid = core_req_valid_q;
  assign apb_cfg_req = core_req_q;

endmodule
