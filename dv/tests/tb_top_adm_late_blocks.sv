// Blocks sent before a late truncation stay whole

`timescale 1ps / 1ps

module tb_top_adm_late_blocks;
  import bw_tb_pkg::*;

  localparam string Name = "tb_top_adm_late_blocks";
  localparam int unsigned SliceTicks = 2048;
  localparam int unsigned SlowLink = 23;
  localparam int unsigned SlowTicks = 1900;
  localparam bit [31:0] FirstId = 32'd600;
  localparam tb_time_t StartTime = 48'h0000_0E00_0000;

  bw_tb_harness harness ();

  bw_env env;
  bw_adm_monitor adm;

  // Cycle at which each link block of each slice record started, by slice ID
  // and link, and the first block of each record
  longint unsigned block_cycle[bit [31:0]];
  longint unsigned link_block_cycle[bit [31:0]][int];
  bit [31:0] last_block_id;
  int unsigned items[4];
  int unsigned next_control[4];
  bit [31:0] record_id[4];

  // Walk the items of every record: four header beats, then blocks of a control
  // item, its hit items and a pad to the end of the beat
  initial begin
    forever begin
      @(posedge harness.clk);
      for (int u = 0; u < 4; u++) begin
        bit [63:0] beat;
        if (!(harness.up.tvalid[u] && harness.up.tready[u])) continue;
        beat = harness.up.tdata[u];
        if (items[u] == 0) begin
          record_id[u] = beat[63:32];
          next_control[u] = 8;
        end
        for (int half = 0; half < 2; half++) begin
          bit [31:0] item;
          item = (half == 0) ? beat[31:0] : beat[63:32];
          if (items[u] == next_control[u] && item[31:28] == 4'hC) begin
            link_block_cycle[record_id[u]][item[20:16]] = env.clock.cycle;
            if (!block_cycle.exists(record_id[u])) begin
              block_cycle[record_id[u]] = env.clock.cycle;
              last_block_id = record_id[u];
            end
            next_control[u] = items[u] + 1 + item[15:0];
            if (next_control[u] % 2 == 1) next_control[u]++;
          end
          items[u]++;
        end
        if (harness.up.tlast[u]) items[u] = 0;
      end
    end
  end

  // A block that started before the buffer ran out holds every hit of its link
  // in the slice, because its chain was final when it started
  function automatic void check_whole_blocks(bit [31:0] id, longint unsigned until_cycle);
    int k;
    int unsigned whole_blocks;
    k = int'(id - FirstId);
    foreach (link_block_cycle[id][link]) begin
      int unsigned sent;
      int unsigned found;
      if (link_block_cycle[id][link] >= until_cycle) continue;
      whole_blocks++;
      foreach (env.model.slice_hits[k][j]) begin
        tb_hit_t hit;
        hit = env.model.hits[env.model.slice_hits[k][j]];
        if (hit.link != link) continue;
        sent++;
        if (hit.found) found++;
      end
      bw_report::check(found == sent, $sformatf(
                       "slice %0d: block of link %0d left before the buffer ran out with %0d of its %0d hits",
                       id, link, found, sent));
    end
    $display("[%0d] %s: slice %0d had %0d blocks under way before the buffer ran out",
             env.clock.cycle, Name, id, whole_blocks);
  endfunction

  initial begin
    tb_param_set_t set;
    bit [31:0] peak;
    longint unsigned setup_cycle;
    longint unsigned whole_until;
    int unsigned late_with_blocks;
    int unsigned before_exhaustion;

    env = new(Name, harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    adm = new(env);
    env.watchdog_cycles = 2_000_000;
    env.scoreboard.allow_truncation = 1;
    adm.expect_overload = 1;
    env.start();
    adm.start();

    // Three quarters of full load with one link 1,900 ticks behind, so a slice
    // stays open while the blocks of the links that have passed its end leave
    set = tb_default_set();
    set.policy = 1'b1;
    set.slice_ticks = SliceTicks;
    set.window = 2;
    set.low = 6300;
    set.high = 7800;
    env.set_traffic(24'hFF_FFFF, 30.0, 1.0, 10.0, 1.0);
    foreach (env.fe[l]) begin
      env.fe[l].latency = (l == SlowLink) ? SlowTicks : 0;
      env.fe[l].jitter = 2;
      env.fe[l].burst_words = 40;
    end
    env.start_run(set, StartTime, FirstId);

    // Once three blocks of the third slice or later have started, stop every
    // uplink and drive every link at full rate, so the buffer runs out while
    // link 23 is still inside that slice
    while (block_cycle.size() == 0 || last_block_id < FirstId + 2 ||
           link_block_cycle[last_block_id].size() < 3)
      env.wait_ticks(4);
    foreach (env.fe[l]) env.fe[l].full_rate = 1;
    foreach (env.serializer[u]) env.serializer[u].force_xoff = 1;
    $display("[%0d] %s: first block of slice %0d started at cycle %0d, every uplink in XOFF",
             env.clock.cycle, Name, last_block_id, block_cycle[last_block_id]);
    env.rc.write(RegPagesPeak, 32'h0);

    // Read the peak page count until the buffer has run out. Until a read shows
    // 8,192 pages no hit can have found the buffer empty.
    whole_until = 0;
    do begin
      setup_cycle = env.clock.cycle;
      env.rc.read(RegPagesPeak, peak);
      if (peak[13:0] < 14'd8192) whole_until = setup_cycle;
      env.wait_cycles(60);
    end while (peak[13:0] != 14'd8192 && env.clock.cycle < 600_000);
    $display("[%0d] %s: buffer full, last seen with a free page at cycle %0d", env.clock.cycle,
             Name, whole_until);
    foreach (env.serializer[u]) env.serializer[u].force_xoff = 0;
    foreach (env.fe[l]) env.fe[l].full_rate = 0;
    adm.run_ticks(3 * SliceTicks, 500);

    // Stop, drain and account for every hit
    adm.poll_status();
    env.quiesce_links();
    env.rc.run_stop();
    env.rc.wait_drained(8000);
    env.check_run_complete();
    env.check_counters();
    adm.check_final();
    adm.check_accounted(0, 1);

    // At least one record truncated after it started must have sent a block before
    // the buffer ran out
    foreach (adm.records[i]) begin
      bw_adm_record record;
      record = adm.records[i];
      if (!record.well_formed || !record.flags[0] || record.header_flags[0]) continue;
      if (record.block_mask == 0) continue;
      late_with_blocks++;
      $display("[%0d] %s: slice %0d truncated after it started, blocks %06h, first block at cycle %0d",
               env.clock.cycle, Name, record.id, record.block_mask,
               block_cycle.exists(record.id) ? longint'(block_cycle[record.id]) : -1);
      if (block_cycle.exists(record.id) && block_cycle[record.id] < whole_until)
        before_exhaustion++;
      if (link_block_cycle.exists(record.id)) check_whole_blocks(record.id, whole_until);
    end
    $display("[%0d] %s: %0d records truncated after they started with blocks, %0d with a block sent before the buffer ran out",
             env.clock.cycle, Name, late_with_blocks, before_exhaustion);
    bw_report::check(env.scoreboard.truncated_late_records != 0,
                     "no slice was truncated after its record started");
    bw_report::check(before_exhaustion != 0,
                     "no block of a late truncated record left before the buffer ran out");
    env.finish();
  end
endmodule
