// Walk slot helper for the page assembly miter

  // Check the walk slot wherever the walk reads it
  always_comb begin
    if (gold.walk_busy_q) assert (gold.walk_slot_q == gate.walk_slot_q);
  end
