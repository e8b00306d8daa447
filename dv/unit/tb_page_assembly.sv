// Page assembly testbench

module tb_page_assembly;
  import bw_pkg::*;

  localparam int unsigned PoolPages = 512;
  localparam int unsigned ReadyDepth = ReadyQueueDepth;
  localparam int unsigned MaxOpen = 4;
  localparam int unsigned BusyLinks = 3;

  logic clk;
  logic rst_n;

  logic [1:0] rtr_pa_valid;
  rtr_item_t [1:0] rtr_pa_item;
  logic pa_rtr_ready;

  `include "bw_page_assembly_instance.svh"

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  string test_name;
  longint unsigned cycle;
  int errors;
  int checks;

  // Stimulus settings
  int item_percent;
  int marker_percent;
  int close_percent;
  int offer_percent;
  int write_ready_percent;
  bit busy_links_only;
  bit draining;

  // Slices in flight, by slice number, oldest first
  int open_slices[$];
  int next_slice;
  int link_slice[NumLinks];

  // Cases that the stage split must handle
  int last_links[$];
  int back_to_back;

  function automatic void fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) fail(message);
  endfunction

  `include "bw_page_assembly_model.svh"

  task automatic accept_items();
    int links_now[$];
    decide_page_assembly();
    if (!pa_rtr_ready) begin
      last_links.delete();
      return;
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (rtr_pa_valid[lane]) begin
        accepted_pa.push_back(rtr_pa_item[lane]);
        if (rtr_pa_item[lane].kind != RTR_CLOSE) begin
          links_now.push_back(int'(rtr_pa_item[lane].link));
          foreach (last_links[index]) begin
            if (last_links[index] == int'(rtr_pa_item[lane].link)) back_to_back++;
          end
        end
      end
    end
    last_links = links_now;
  endtask

  // Pick a link for a new item. Most items come from a few links, so one link is often
  // accepted in consecutive cycles.
  function automatic int pick_link(int other);
    int link;
    do begin
      if (busy_links_only || $urandom_range(99) < 80) link = $urandom_range(BusyLinks - 1);
      else link = $urandom_range(NumLinks - 1);
    end while (link == other);
    return link;
  endfunction

  // Form an item of a link, which moves forward through the open slices and never goes back
  function automatic rtr_item_t make_item(int link);
    rtr_item_t item;
    int newest = open_slices[open_slices.size()-1];
    if (link_slice[link] < open_slices[0]) link_slice[link] = open_slices[0];
    if (link_slice[link] < newest && $urandom_range(99) < 10) link_slice[link]++;
    item.kind = ($urandom_range(99) < marker_percent) ? RTR_MARKER : RTR_HIT;
    item.link = link_t'(link);
    item.slot = slot_t'(link_slice[link] % NumSlots);
    item.tick = tick_t'($urandom);
    item.payload = payload_t'($urandom);
    return item;
  endfunction

  // Drive the next items once the present ones have been taken. A close token travels alone.
  task automatic drive_items();
    bit taken = pa_rtr_ready || rtr_pa_valid == '0;
    if (!taken) return;
    rtr_pa_valid <= '0;
    if (draining && open_slices.size() == 0) return;
    if ((draining || open_slices.size() > 1) && $urandom_range(99) < close_percent) begin
      rtr_item_t close_item = '0;
      close_item.kind = RTR_CLOSE;
      close_item.slot = slot_t'(open_slices[0] % NumSlots);
      void'(open_slices.pop_front());
      rtr_pa_valid <= 2'b01;
      rtr_pa_item[0] <= close_item;
      return;
    end
    if (!draining && open_slices.size() < MaxOpen) begin
      open_slices.push_back(next_slice);
      next_slice++;
    end
    if ($urandom_range(99) < item_percent) begin
      int first = pick_link(-1);
      rtr_pa_valid[0] <= 1'b1;
      rtr_pa_item[0] <= make_item(first);
      if ($urandom_range(99) < item_percent) begin
        rtr_pa_valid[1] <= 1'b1;
        rtr_pa_item[1] <= make_item(pick_link(first));
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      accept_items();
      take_pages();
      check_pa_outcomes();
      take_reports();
      if (pa_bm_wr_valid && bm_pa_wr_ready) sink_write();
      drive_items();
      for (int index = 0; index < 2; index++) begin
        if (ready_queue.size() < ReadyDepth && page_pool.size() != 0) begin
          ready_queue.push_back(page_t'(page_pool.pop_front()));
        end
      end
    end
    cycle <= cycle + 1;
    bm_pa_page_valid[0] <= ready_queue.size() >= 1 && $urandom_range(99) < offer_percent;
    bm_pa_page_valid[1] <= ready_queue.size() >= 2 && $urandom_range(99) < offer_percent;
    bm_pa_page[0] <= (ready_queue.size() >= 1) ? ready_queue[0] : '0;
    bm_pa_page[1] <= (ready_queue.size() >= 2) ? ready_queue[1] : '0;
    bm_pa_wr_ready <= $urandom_range(99) < write_ready_percent;
  end

  task automatic run_phase(string name, int cycles);
    $display("[%0d] %s", cycle, name);
    repeat (cycles) @(negedge clk);
  endtask

  // Close every slice and let the last flush leave
  task automatic drain();
    $display("[%0d] drain: close every slice", cycle);
    item_percent = 0;
    close_percent = 100;
    draining = 1;
    for (int guard = 0; guard < 5000 && (open_slices.size() != 0 || flush_order.size() != 0 ||
                                         accepted_pa.size() != 0); guard++) begin
      @(negedge clk);
    end
    repeat (20) @(negedge clk);
    check(open_slices.size() == 0 && flush_order.size() == 0, "flushes still outstanding");
    for (int link = 0; link < NumLinks; link++) begin
      check(expected_pa_mon[link].size() == 0, $sformatf(
            "link %0d has %0d outcomes missing", link, expected_pa_mon[link].size()));
    end
    check(page_pool.size() + ready_queue.size() == PoolPages, $sformatf(
          "%0d pages not returned", PoolPages - page_pool.size() - ready_queue.size()));
  endtask

  initial begin
    if (!$value$plusargs("TEST_NAME=%s", test_name)) test_name = "tb_page_assembly";
    cycle = 0;
    errors = 0;
    checks = 0;
    rst_n = 1'b0;
    rtr_pa_valid = '0;
    rtr_pa_item = '0;
    bm_pa_page_valid = '0;
    bm_pa_page = '0;
    bm_pa_wr_ready = 1'b0;
    next_slice = 0;
    for (int link = 0; link < NumLinks; link++) link_slice[link] = 0;
    for (int page = 0; page < PoolPages; page++) page_pool.push_back(page);
    page_pool.shuffle();
    open_slices.push_back(next_slice);
    next_slice++;
    item_percent = 90;
    marker_percent = 10;
    close_percent = 1;
    offer_percent = 99;
    write_ready_percent = 90;
    busy_links_only = 1;
    draining = 0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    run_phase("three links, one link in consecutive cycles", 4000);
    offer_percent = 20;
    run_phase("three links, pages scarce", 3000);
    offer_percent = 99;
    write_ready_percent = 20;
    run_phase("three links, slow write path", 3000);
    busy_links_only = 0;
    write_ready_percent = 70;
    offer_percent = 90;
    close_percent = 3;
    run_phase("all links, frequent closes", 6000);
    drain();

    $display("page assembly: %0d placed, %0d truncated, %0d chains, %0d flushes", count_pa_placed,
             count_pa_truncated, chains_seen, flushes_seen);
    $display("one link in consecutive cycles %0d times, same slot after a truncation %0d times",
             back_to_back, trunc_then_same_slot);
    check(back_to_back > 1000, "too few items of one link in consecutive cycles");
    check(trunc_then_same_slot > 10, "too few hits of a slot right after its truncation");
    check(count_pa_truncated > 0 && count_pa_placed > 0, "an outcome never occurred");
    errors += int'(bw_sva_pkg::failures);
    $display("%0d checks, %0d errors", checks, errors);
    if (errors == 0 && checks > 0) begin
      $display("TEST PASSED: %s", test_name);
    end else begin
      $fatal(1, "TEST FAILED: %s", test_name);
    end
    $finish;
  end

endmodule