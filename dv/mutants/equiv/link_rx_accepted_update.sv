// Accepted time helper for the receiver miter

  // Bound the copies' differences to times that are not read
  // The mutant loads the accepted time from the capture register in the first cycle after
  // reset. Until a time is accepted, neither copy reads it, and an accepted time reaches the
  // check through the capture register in the cycle it is loaded. The held check and the idle
  // check registered from it may also differ while no word reads them or while the check against
  // the capture register is selected.
  always_comb begin
    if (gold.accepted_update_q != gate.accepted_update_q) begin
      assert (!gold.accepted_valid_q);
    end
    if (gold.accepted_time_q != gate.accepted_time_q) begin
      assert (!gold.accepted_valid_q || gold.accepted_update_q);
    end
    if (gold.behind_held_s4 != gate.behind_held_s4) begin
      assert (!gold.accepted_valid_q || gold.accepted_update_q || !gold.word_valid_s4 ||
              gold.capture_select_q);
    end
    if (gold.capture_idle_bad_s5 != gate.capture_idle_bad_s5) begin
      assert (!gold.capture_idle_s5);
    end
  end
