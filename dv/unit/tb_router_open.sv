// Slices opened while hits flow

module tb_router_open;
  import bw_pkg::*;

  `include "bw_hit_router_instance.svh"

  int errors = 0;
  int placed = 0;
  longint unsigned base_time;
  int open_delay;
  int open_slices;
  string test_name;

  // Keep every link busy with hits at tick 10 of slice 0
  always_ff @(posedge clk) begin
    for (int link = 0; link < NumLinks; link++) begin
      rx_rtr_item[link].kind <= ITEM_HIT;
      rx_rtr_item[link].tick_time <= base_time + 10;
      rx_rtr_item[link].payload <= payload_t'(link);
    end
  end

  // Check every placed item against slot 0
  always @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (rst_n && rtr_pa_valid[lane] && pa_rtr_ready && rtr_pa_item[lane].kind == RTR_HIT) begin
        placed++;
        if (rtr_pa_item[lane].slot != 0 || rtr_pa_item[lane].tick != 10) begin
          errors++;
          $display(
              "MISPLACED: open_delay %0d lane %0d link %0d slot %0d tick %0d (expected slot 0 tick 10)",
              open_delay, lane, rtr_pa_item[lane].link, rtr_pa_item[lane].slot,
              rtr_pa_item[lane].tick);
        end
      end
    end
  end

  task automatic open_slice(input slot_t slot, input longint unsigned start);
    st_rtr_open_valid <= 1'b1;
    st_rtr_open.slot <= slot;
    st_rtr_open.slice_id <= 32'(slot);
    st_rtr_open.start <= start;
    st_rtr_open.ticks <= 13'd256;
    st_rtr_open.link_mask <= '1;
    st_rtr_open.truncated <= 1'b0;
    do @(posedge clk); while (!rtr_st_open_ready);
    st_rtr_open_valid <= 1'b0;
  endtask

  task automatic run_case(input longint unsigned base, input int delay);
    base_time = base;
    open_delay = delay;
    rst_n = 1'b0;
    rx_rtr_valid = '0;
    st_rtr_open_valid = 1'b0;
    st_rtr_close_valid = 1'b0;
    st_rtr_close_slot = '0;
    st_rtr_next_mask = '1;
    st_rtr_window_tag = '0;
    st_rtr_started = 1'b0;
    st_rtr_running = 1'b0;
    st_rtr_run_start_time = base;
    pa_rtr_ready = 1'b1;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);
    st_rtr_started <= 1'b1;
    st_rtr_running <= 1'b1;
    repeat (4) @(posedge clk);
    open_slice(5'd0, base);
    rx_rtr_valid <= '1;
    for (int slice = 1; slice < open_slices; slice++) begin
      repeat (slice == open_slices - 1 ? 20 + delay : 4) @(posedge clk);
      open_slice(5'(slice), base + 256 * slice);
    end
    repeat (20) @(posedge clk);
    rx_rtr_valid <= '0;
    repeat (10) @(posedge clk);
  endtask

  initial begin
    if (!$value$plusargs("TEST_NAME=%s", test_name)) test_name = "tb_router_open";

    // Open two slices, then three
    for (open_slices = 2; open_slices <= 3; open_slices++) begin
      // Base with low 16 bits zero, as after 256 slices of 256 ticks from START_TIME 0
      for (int delay = 0; delay < 4; delay++) begin
        $display("case: %0d slices, base 0x10000, last open %0d cycles later", open_slices, delay);
        run_case(64'h1_0000, delay);
      end
      // Base whose low 16 bits are 0xFFF8, so the stale start offset is 8, below the hit offset of 10
      for (int delay = 0; delay < 4; delay++) begin
        $display("case: %0d slices, base 0xFFF8, last open %0d cycles later", open_slices, delay);
        run_case(64'h0_FFF8, delay);
      end
    end
    $display("placed %0d hits, %0d misplaced", placed, errors);
    if (placed == 0) $fatal(1, "no hit placed");
    if (errors != 0) $error("hits placed in the wrong slot");
    else if (bw_sva_pkg::failures != 0) $error("%0d assertions failed", bw_sva_pkg::failures);
    else $display("TEST PASSED: %s", test_name);
    $finish;
  end
endmodule
