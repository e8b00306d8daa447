// Started flag helper for the router miter

  // Bound the started flag difference to the cycle after reset
  always_comb begin
    if (rst_n && since_reset_q != 8'd1) assert (gold.started_q == gate.started_q);
    if (rst_n && since_reset_q == 8'd1) assert (!gold.alive_q && !gold.close_pending_q);
  end

  // Check pipeline contents, which may differ only in the run flags of empty stages
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    always_comb begin
      assert (gold.item_s1[lane].kind == gate.item_s1[lane].kind);
      assert (gold.item_s1[lane].link == gate.item_s1[lane].link);
      assert (gold.item_s1[lane].close_slot == gate.item_s1[lane].close_slot);
      assert (gold.item_s1[lane].tick_time == gate.item_s1[lane].tick_time);
      assert (gold.item_s1[lane].payload == gate.item_s1[lane].payload);
      assert (gold.item_s1[lane].running == gate.item_s1[lane].running);
      if (gold.valid_s1[lane]) assert (gold.item_s1[lane].started == gate.item_s1[lane].started);

      assert (gold.item_s2[lane].kind == gate.item_s2[lane].kind);
      assert (gold.item_s2[lane].link == gate.item_s2[lane].link);
      assert (gold.item_s2[lane].close_slot == gate.item_s2[lane].close_slot);
      assert (gold.item_s2[lane].tick_time == gate.item_s2[lane].tick_time);
      assert (gold.item_s2[lane].payload == gate.item_s2[lane].payload);
      assert (gold.item_s2[lane].offset == gate.item_s2[lane].offset);
      assert (gold.item_s2[lane].before_window == gate.item_s2[lane].before_window);
      assert (gold.item_s2[lane].beyond_window == gate.item_s2[lane].beyond_window);
      assert (gold.item_s2[lane].running == gate.item_s2[lane].running);
      if (gold.valid_s2[lane]) assert (gold.item_s2[lane].prerun == gate.item_s2[lane].prerun);

      assert (gold.item_s3[lane].kind == gate.item_s3[lane].kind);
      assert (gold.item_s3[lane].link == gate.item_s3[lane].link);
      assert (gold.item_s3[lane].close_slot == gate.item_s3[lane].close_slot);
      assert (gold.item_s3[lane].tick_time == gate.item_s3[lane].tick_time);
      assert (gold.item_s3[lane].payload == gate.item_s3[lane].payload);
      assert (gold.item_s3[lane].offset == gate.item_s3[lane].offset);
      assert (gold.item_s3[lane].before_window == gate.item_s3[lane].before_window);
      assert (gold.item_s3[lane].beyond_window == gate.item_s3[lane].beyond_window);
      assert (gold.item_s3[lane].running == gate.item_s3[lane].running);
      assert (gold.item_s3[lane].select == gate.item_s3[lane].select);
      assert (gold.item_s3[lane].in_mask == gate.item_s3[lane].in_mask);
      if (gold.valid_s3[lane]) assert (gold.item_s3[lane].prerun == gate.item_s3[lane].prerun);
    end
  end
