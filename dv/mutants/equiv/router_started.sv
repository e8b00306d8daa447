// Started flag helper for the router miter

  // Bound the started flag difference to the cycles before the router comes alive. The reset
  // stage holds the router in reset for two cycles after rst_n rises, so the count from rst_n
  // no longer marks that cycle.
  always_comb begin
    if (gold.alive_q) assert (gold.started_q == gate.started_q);
  end

  // Check the run flags of every stage that holds an item
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    always_comb begin
      if (gold.valid_s1[lane]) assert (gold.item_s1[lane].started == gate.item_s1[lane].started);
      if (gold.stages_rtr_valid_s2[lane]) begin
        assert (gold.stages_rtr_item_s2[lane].prerun == gate.stages_rtr_item_s2[lane].prerun);
      end
      if (gold.stages_rtr_valid_s3[lane]) begin
        assert (gold.stages_rtr_item_s3[lane].prerun == gate.stages_rtr_item_s3[lane].prerun);
      end
    end
  end
