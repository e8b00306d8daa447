// Walk slot helper for the page assembly miter

  // Check the walk slot and the match it gives wherever the walk reads them
  always_comb begin
    if (gold.walk_busy_q) assert (gold.walk_slot_q == gate.walk_slot_q);
    if (gold.walk_flush_s2) assert (gold.walk_slot_q == gate.walk_slot_q);
    if (gold.walk_step_s2) assert (gold.walk_match_s2 == gate.walk_match_s2);
  end
