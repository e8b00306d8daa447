// Front-end hold reaction and record decoding, checked without the design

`timescale 1ps / 1ps

module tb_adm_selftest;
  import bw_tb_pkg::*;

  // Run a front end through one hold episode and measure its reaction
  task automatic hold_episode(bit ignore, bit worst_case, output int stop_ticks,
                              output int unsigned idles_held, output int resume_ticks);
    bw_fe_link fe;
    tb_time_t now;
    tb_time_t hold_from;
    tb_time_t hold_to;
    tb_time_t last_hit;
    tb_time_t first_after;
    bit have_after;
    int unsigned seen_hits;
    fe = new(0);
    fe.source = new(1.0, 1.0, 0.0, 1.0, 1);
    fe.keep_good_hits = 1;
    fe.ignore_hold = ignore;
    fe.hold_worst_case = worst_case;
    fe.start(0);
    hold_from = 200 + tb_range(0, 15);
    hold_to = hold_from + 400;
    idles_held = 0;
    have_after = 0;
    seen_hits = 0;
    last_hit = 0;
    for (now = 1; now < hold_to + 200; now++) begin
      fe.tick(now, 15 * now, now >= hold_from && now < hold_to);

      // Take the hits of closed frames and count idles sent while held
      while (seen_hits < fe.good_time.size()) begin
        tb_time_t value;
        value = fe.good_time[seen_hits];
        seen_hits++;
        if (value < hold_to && value > last_hit) last_hit = value;
        if (value >= hold_to && !have_after) begin
          first_after = value;
          have_after = 1;
        end
      end
      foreach (fe.words[i])
      if (fe.words[i].ctrl && fe.words[i].data[31:28] == 4'h5 && now >= hold_from + 80 &&
          now < hold_to)
        idles_held++;
      fe.words.delete();
    end
    stop_ticks = int'(last_hit) - int'(hold_from);
    resume_ticks = have_after ? int'(first_after) - int'(hold_to) : -1;
  endtask

  // Decode a format-3 record built by hand, then one in the old layout
  task automatic check_decode();
    bw_adm_record record;
    record = new();
    record.items = '{
        32'hF003_0007,
        32'd42,
        32'h0,
        32'h0,
        32'h4000_1001,
        32'h00FF_FFFF,
        32'h0,
        32'h0,
        32'hC005_0001,
        {1'b0, 12'd9, 19'h12345},
        32'hE000_00C3,
        32'd17,
        32'h0000_0020,
        32'h0000_0020,
        32'h0000_0020,
        32'h0000_0100,
        32'h0007_0001,
        32'h0
    };
    record.decode();
    bw_report::check(record.well_formed && record.id == 42 && record.epoch == 7 &&
                     record.header_flags == 8'h01 && record.flags == 8'hC3 &&
                     record.hit_total == 17 && record.uncorrectable_links == 24'h20 &&
                     record.corrected_links == 24'h20 && record.block_mask == 24'h20 &&
                     record.dead_links == 24'h100 && record.blocks == 1,
                     "format-3 record decoded wrongly");
    record.items[0][23:16] = 8'h02;
    record.decode();
    bw_report::check(!record.well_formed, "record of format 2 taken as format 3");
    record.items[0][23:16] = 8'h03;
    record.items.delete(12);
    record.items.delete(12);
    record.decode();
    bw_report::check(!record.well_formed, "record with a three-beat trailer taken as format 3");
    $display("record decode cases done");
  endtask

  // Work the HOLD rule through overload, policy and drain state
  task automatic check_hold_rule();
    bit [23:0] passed;
    passed = 24'h00_0F0F;
    bw_report::check(bw_hold_rule::required(1, 1, 1, passed) == 24'hFF_FFFF,
                     "overload with a slice draining holds fewer than every link");
    bw_report::check(bw_hold_rule::required(1, 1, 0, passed) == passed,
                     "overload with nothing draining holds other than the passed or waiting links");
    bw_report::check(bw_hold_rule::required(0, 1, 1, passed) == 0, "hold without overload");
    bw_report::check(bw_hold_rule::required(1, 0, 1, passed) == 0, "hold under TRUNCATE");
    $display("hold rule cases done");
  endtask

  initial begin
    int stop_ticks;
    int resume_ticks;
    int unsigned idles_held;
    int worst;
    int best;
    real mean;

    check_decode();
    check_hold_rule();

    // Stop within 80 ticks at a random point, keep sending idles, resume
    worst = -1;
    best = 1000;
    mean = 0;
    for (int trial = 0; trial < 40; trial++) begin
      hold_episode(0, 0, stop_ticks, idles_held, resume_ticks);
      if (stop_ticks > worst) worst = stop_ticks;
      if (stop_ticks < best) best = stop_ticks;
      mean += stop_ticks / 40.0;
      bw_report::check(stop_ticks < 80, $sformatf("hits went on %0d ticks after hold",
                                                  stop_ticks));
      bw_report::check(idles_held >= 10, $sformatf("%0d idles while held", idles_held));
      bw_report::check(resume_ticks >= 0 && resume_ticks < 40, $sformatf(
                       "hits resumed %0d ticks after hold fell", resume_ticks));
    end
    $display("Hold reaction: last hit %0d to %0d ticks after hold, mean %0.1f", best, worst, mean);
    bw_report::check(worst >= 60 && best <= 20, "hold reaction delays are not spread over 80 ticks");

    // React at the full 80 ticks in the worst case
    hold_episode(0, 1, stop_ticks, idles_held, resume_ticks);
    $display("Hold reaction, worst case: last hit %0d ticks after hold", stop_ticks);
    bw_report::check(stop_ticks >= 78 && stop_ticks < 80, $sformatf(
                     "worst-case reaction stopped hits after %0d ticks", stop_ticks));

    // Ignore hold altogether
    hold_episode(1, 0, stop_ticks, idles_held, resume_ticks);
    $display("Hold ignored: last hit %0d ticks after hold rose", stop_ticks);
    bw_report::check(stop_ticks >= 398, $sformatf("a front end ignoring hold stopped after %0d ticks",
                                                  stop_ticks));

    if (bw_report::errors == 0 && bw_report::checks > 0) begin
      $display("tb_adm_selftest: %0d checks", bw_report::checks);
      $display("TEST PASSED: tb_adm_selftest");
      $finish;
    end
    $fatal(1, "tb_adm_selftest: %0d errors in %0d checks", bw_report::errors, bw_report::checks);
  end
endmodule
