// Cursor helper for the trigger matcher miter

  // Drive the run flag as the slice table does
  // The run flag rises only in the cycle after a START, so no trigger is queued before the first
  // START after reset. The slice table leaves reset on the same edge as the matcher and takes no
  // START before it.
  logic run_started_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) run_started_q <= 1'b0;
    else if (st_trig_start && gold.local_rst_n) run_started_q <= 1'b1;
  end

  always_comb begin
    if (!run_started_q) assume (!st_trig_running);
  end

  // Bound the cursor difference to an idle engine with an empty queue and no event waiting
  // It ends with the keep pointer load in the cycle after the last START.
  always_comb begin
    if (gold.cursor_q != gate.cursor_q) begin
      assert (gold.state_q == 3'd0);
      assert (gold.queue_count_q == '0);
      assert (!gold.ev_valid_q);
      assert (!run_started_q || gold.restart_q[0]);
    end
  end
