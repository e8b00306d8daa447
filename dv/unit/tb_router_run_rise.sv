// Router items granted on the cycle a run starts

module tb_router_run_rise;
  import bw_pkg::*;

  `include "bw_hit_router_instance.svh"

  int masked = 0;
  int prerun = 0;
  int other = 0;
  int cycle = 0;
  int start_cycle = -1;

  // Send hits of time 0x2010 on every link, ahead of the run start at 0x2000
  always_ff @(posedge clk) begin
    for (int link = 0; link < NumLinks; link++) begin
      rx_rtr_item[link].kind <= ITEM_HIT;
      rx_rtr_item[link].tick_time <= 48'h2010;
      rx_rtr_item[link].payload <= payload_t'(link);
    end
  end

  // Count the drop outcomes
  always @(posedge clk) begin
    cycle++;
    for (int lane = 0; lane < 2; lane++) begin
      if (rst_n && rtr_mon_valid[lane]) begin
        case (rtr_mon_event[lane].outcome)
          DROP_MASKED: begin
            masked++;
            $display("cycle %0d (run started at %0d): link %0d counted MASKED", cycle,
                     start_cycle, rtr_mon_event[lane].link);
          end
          DROP_PRERUN: prerun++;
          default: other++;
        endcase
      end
    end
  end

  initial begin
    rst_n = 1'b0;
    rx_rtr_valid = '0;
    st_rtr_open_valid = 1'b0;
    st_rtr_open = '0;
    st_rtr_close_valid = 1'b0;
    st_rtr_close_slot = '0;
    st_rtr_next_mask = '1;
    st_rtr_window_tag = '0;
    st_rtr_started = 1'b0;
    st_rtr_running = 1'b0;
    st_rtr_run_start_time = '0;
    pa_rtr_ready = 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Let hits flow before the run, then start it as the slice table does, both flags together
    rx_rtr_valid <= '1;
    repeat (30) @(posedge clk);
    st_rtr_started <= 1'b1;
    st_rtr_running <= 1'b1;
    st_rtr_run_start_time <= 48'h2000;
    start_cycle = cycle + 1;
    repeat (40) @(posedge clk);
    $display("outcomes: %0d prerun, %0d masked, %0d other", prerun, masked, other);
    if (prerun == 0) $fatal(1, "no hit reached the router before the run");
    if (masked != 0) $error("hits of every link, all in the run's first slice, were counted MASKED");
    else if (bw_sva_pkg::failures != 0) $error("%0d assertions failed", bw_sva_pkg::failures);
    else $display("TEST PASSED: tb_router_run_rise");
    $finish;
  end
endmodule
