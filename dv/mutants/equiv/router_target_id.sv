// Target slice helper for the router miter

  // Drive the armed mask as the slice table does
  // The mask and the accepted arm rise in the same cycle, so no commit is armed before the
  // first accepted arm after reset.
  logic arm_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) arm_seen_q <= 1'b0;
    else if (st_cfg_arm_done && st_cfg_arm_accepted) arm_seen_q <= 1'b1;
  end

  always_comb begin
    if (!arm_seen_q && !(st_cfg_arm_done && st_cfg_arm_accepted)) begin
      assume (rtr_target_armed_mask == '0);
    end
  end

  // Check the target after the first arm, and the match wherever the search reads it
  always_comb begin
    if (rst_n && arm_seen_q) assert (gold.target_id_q == gate.target_id_q);
    if (rst_n && gold.cursor_valid_q) assert (gold.match_q == gate.match_q);
  end
