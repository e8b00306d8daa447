// End room helper for the trigger matcher miter

  // Bound the end room difference to the idle and find states
  // Every step into the back or forward walk writes the register.
  always_comb begin
    if (gold.state_q != 3'd0 && gold.state_q != 3'd1) begin
      assert (gold.last_end_room_q == gate.last_end_room_q);
    end
  end
