// Environment self-test without the design

`timescale 1ps / 1ps

module tb_env_selftest;
  import bw_tb_pkg::*;

  // Check the CRCs against their published check values
  task automatic check_crcs();
    string text;
    bit [15:0] crc16;
    bit [31:0] items[$];
    bit [31:0] crc32;
    text  = "123456789";
    crc16 = 16'hFFFF;
    foreach (text[i]) crc16 = tb_crc16_byte(crc16, text[i]);
    bw_report::check(crc16 == 16'h29B1, $sformatf("CRC-16 check value %04h", crc16));
    crc16 = tb_crc16_word(16'hFFFF, 32'h3132_3334);
    bw_report::check(
        crc16 == tb_crc16_byte(
        tb_crc16_byte(tb_crc16_byte(tb_crc16_byte(16'hFFFF, 8'h31), 8'h32), 8'h33), 8'h34),
        "CRC-16 word order");
    items = '{32'h3433_3231, 32'h3837_3635};
    crc32 = tb_crc32_items(items, 2);
    bw_report::check(crc32 == 32'h9AE0_DAAF, $sformatf("CRC-32 of 12345678 is %08h", crc32));
    $display("CRC check values done");
  endtask

  // Measure the bursty source against its parameters
  task automatic check_source(real mean_active, real cv2_active, real mean_silent, real cv2_silent,
                              int unsigned spacing);
    bw_erw_source source;
    int unsigned ticks;
    int unsigned hits;
    real periods[2][$];
    real mean[2];
    real variance[2];
    real occupancy;
    source = new(mean_active, cv2_active, mean_silent, cv2_silent, spacing);
    ticks  = 400000;
    for (int t = 0; t < ticks; t++) hits += source.step();

    // Measure the periods straight from the period draws
    for (int i = 0; i < 20000; i++) begin
      periods[0].push_back(bw_erw_source::draw_period(
                           mean_active, bw_erw_source::mixture_weight(mean_active, cv2_active)));
      periods[1].push_back(bw_erw_source::draw_period(
                           mean_silent, bw_erw_source::mixture_weight(mean_silent, cv2_silent)));
    end
    for (int p = 0; p < 2; p++) begin
      mean[p] = 0;
      variance[p] = 0;
      for (int i = 0; i < periods[p].size(); i++) mean[p] += periods[p][i];
      mean[p] /= periods[p].size();
      for (int i = 0; i < periods[p].size(); i++) variance[p] += (periods[p][i] - mean[p]) ** 2;
      variance[p] /= periods[p].size();
    end
    occupancy = real'(hits) / ticks;
    $display(
        "source %0.0f/%0.1f %0.0f/%0.1f k=%0d: active mean %0.2f cv2 %0.2f, silent mean %0.2f cv2 %0.2f, occupancy %0.3f (model %0.3f)",
        mean_active, cv2_active, mean_silent, cv2_silent, spacing, mean[0],
        variance[0] / mean[0] ** 2, mean[1], variance[1] / mean[1] ** 2, occupancy,
        source.occupancy());
    bw_report::check(mean[0] > 0.93 * mean_active && mean[0] < 1.07 * mean_active,
                     "active period mean");
    bw_report::check(mean[1] > 0.93 * mean_silent && mean[1] < 1.07 * mean_silent,
                     "silent period mean");
    bw_report::check(
        variance[0] / mean[0] ** 2 > 0.8 * cv2_active &&
                     variance[0] / mean[0] ** 2 < 1.2 * cv2_active,
        "active period variation");
    bw_report::check(
        variance[1] / mean[1] ** 2 > 0.8 * cv2_silent &&
                     variance[1] / mean[1] ** 2 < 1.2 * cv2_silent,
        "silent period variation");
    bw_report::check(occupancy > 0.9 * source.occupancy() && occupancy < 1.1 * source.occupancy(),
                     "source occupancy");
  endtask

  // Send a front end's words through the mirror and compare with what it built
  task automatic check_frames();
    bw_fe_link fe;
    bw_rx_mirror mirror;
    tb_time_t now;
    tb_time_t accepted_time[$];
    bit [18:0] accepted_payload[$];
    int unsigned framing_min;
    int unsigned framing_max;
    int unsigned markers;
    int unsigned captures;
    tb_time_t last_marker;
    longint unsigned cycle;
    fe = new(3);
    mirror = new(3);
    fe.source = new(20.0, 2.0, 12.0, 1.5, 1);
    fe.latency = 700;
    fe.jitter = 4;
    fe.error_chance = 0.2;
    fe.error_kinds = '{
        FE_ERR_CRC,
        FE_ERR_COUNT,
        FE_ERR_STRAY,
        FE_ERR_BAD_TYPE,
        FE_ERR_HEADER_IN_FRAME,
        FE_ERR_TIMESTAMP,
        FE_ERR_ORDER,
        FE_ERR_EXTRA_HIT,
        FE_ERR_HEADER_AHEAD
    };
    fe.keep_good_hits = 1;
    now = 48'h0000_00FF_F000;
    fe.start(now);
    cycle = 0;
    for (int t = 0; t < 40000; t++) begin
      now++;
      fe.tick(now, cycle, 1'b0);
      for (int c = 0; c < 15; c++) begin
        tb_word_t word;
        cycle++;
        if (fe.transmit(cycle, word)) begin
          mirror.word(word.data, word.ctrl, now);
          foreach (mirror.out_hit_time[i]) begin
            if (accepted_time.size() != 0)
              bw_report::check(mirror.out_hit_time[i] >= accepted_time[$], "hits out of order");
            if (markers != 0)
              bw_report::check(mirror.out_hit_time[i] >= last_marker, "hit older than an idle");
            accepted_time.push_back(mirror.out_hit_time[i]);
            accepted_payload.push_back(mirror.out_hit_payload[i]);
          end
          if (mirror.out_marker) begin
            markers++;
            last_marker = mirror.out_marker_time;
          end

          // Take a newest time from each good frame's last hit and from each marker only
          if (mirror.out_hit_time.size() != 0)
            bw_report::check(mirror.out_newest &&
                             mirror.out_newest_time == mirror.out_hit_time[$],
                             "newest time of a good frame is not its last hit");
          else if (mirror.out_marker)
            bw_report::check(mirror.out_newest && mirror.out_newest_time == mirror.out_marker_time,
                             "newest time of a marker is not its time");
          else bw_report::check(!mirror.out_newest, "newest time taken from a dropped word");
          if (mirror.out_newest) captures++;
        end
      end
    end
    framing_min = fe.kind_count[FE_ERR_COUNT] + fe.kind_count[FE_ERR_STRAY] +
        fe.kind_count[FE_ERR_BAD_TYPE] + fe.kind_count[FE_ERR_HEADER_IN_FRAME] +
        fe.kind_count[FE_ERR_ORDER] + fe.kind_count[FE_ERR_EXTRA_HIT];
    framing_max = framing_min + fe.kind_count[FE_ERR_ORDER] + fe.kind_count[FE_ERR_EXTRA_HIT];
    $display(
        "frames: %0d built, %0d with errors, %0d good, %0d hits sent good, %0d accepted, %0d idles, crc %0d framing %0d-%0d ts %0d, time wrapped %0d",
        fe.frames_built, fe.errors_injected, mirror.frames, fe.good_time.size(),
        accepted_time.size(), markers, mirror.crc_errors, mirror.framing_min, mirror.framing_max,
        mirror.timestamp_errors, now[24]);
    bw_report::check(fe.errors_injected > 100, "too few errors injected");
    bw_report::check(mirror.locked && mirror.lock_losses == 0, "mirror lost lock");
    bw_report::check(accepted_time.size() == fe.good_time.size(), "accepted hit count");
    foreach (accepted_time[i]) begin
      if (i >= fe.good_time.size()) break;
      bw_report::check(
          accepted_time[i] == fe.good_time[i] && accepted_payload[i] == fe.good_payload[i],
          $sformatf(
          "accepted hit %0d: %0h/%05h, sent %0h/%05h",
          i,
          accepted_time[i],
          accepted_payload[i],
          fe.good_time[i],
          fe.good_payload[i]
          ));
    end
    bw_report::check(mirror.crc_errors == fe.kind_count[FE_ERR_CRC] +
                     fe.kind_count[FE_ERR_HEADER_AHEAD], "CRC error count");
    bw_report::check(captures == mirror.frames + markers && fe.kind_count[FE_ERR_HEADER_AHEAD] > 10,
                     $sformatf("%0d newest times from %0d good frames and %0d markers", captures,
                               mirror.frames, markers));
    bw_report::check(mirror.timestamp_errors == fe.kind_count[FE_ERR_TIMESTAMP],
                     "timestamp error count");
    bw_report::check(mirror.framing_min == framing_min && mirror.framing_max == framing_max,
                     "framing error range");
    bw_report::check(now[24] == 1'b1, "the run did not cross a timestamp wrap");
  endtask

  // Work small cases through the window model by hand
  task automatic check_model();
    bw_ref_model   model;
    tb_param_set_t set;
    model = new();
    set = tb_default_set();
    set.slice_ticks = 16;
    set.window = 2;
    set.link_mask = 24'h00_000F;
    model.run_started(48'd1000, 32'd7, set, 100);

    // Slices 0 and 1 are open from the start: 1000 to 1031
    bw_report::check(model.run.newest == 1, "two slices open at start");
    model.add_hit(0, 48'd999, 19'h1, 200);
    model.add_hit(0, 48'd1005, 19'h2, 210);
    model.add_hit(1, 48'd1020, 19'h3, 220);
    bw_report::check(model.hits[0].slice_index == -1, "hit before start is prerun");
    bw_report::check(model.hits[1].slice_index == 0 && model.hits[2].slice_index == 1,
                     "hit slices");
    bw_report::check(!model.run.close_cycle.exists(0), "slice 0 still open");

    // A masked link's item never slides the window
    model.add_marker(5, 48'd1040, 230);
    bw_report::check(model.run.newest == 1, "masked link moved the window");

    // An idle at 1040 opens slice 2 and closes slice 0 at its cycle
    model.add_marker(2, 48'd1040, 300);
    bw_report::check(model.run.newest == 2 && model.run.close_cycle[0] == 300,
                     "idle beyond the window closes slice 0");

    // A hit three slices ahead closes two more
    model.add_hit(3, 48'd1090, 19'h4, 400);
    bw_report::check(
        model.run.newest == 5 && model.run.close_cycle[1] == 400 && model.run.close_cycle[3] == 400,
        "jump closes every slice it passes");
    bw_report::check(model.slice_start(5) == 48'd1080, "slice start");

    // Placement rule around the close of slice 1 at cycle 400
    bw_report::check(model.must_place(1, 400 - model.depth_close_allowance_cycles - 1), "early hit placed");
    bw_report::check(!model.must_place(1, 400 - model.depth_close_allowance_cycles), "late hit either");

    // Stop closes the rest
    model.run_stopped(900);
    bw_report::check(model.run.closed_by_stop.exists(4) && model.run.closed_by_stop.exists(5
                     ) && !model.run.closed_by_stop.exists(3), "stop closes open slices only");
    model.add_hit(0, 48'd1100, 19'h5, 950);
    bw_report::check(model.hits[4].slice_index == -2, "hit after stop");
    model.add_hit(1, 48'd1085, 19'h6, 960);
    bw_report::check(model.hits[5].slice_index == 5 && !model.must_place(5, 960),
                     "hit after stop in a slice the stop closes is placed or stale");

    // Deepen the window and lengthen slices from slice 3, then shrink it to one from slice 6
    model = new();
    model.run_started(48'd1000, 32'd0, set, 100);
    set.slice_ticks = 32;
    set.window = 4;
    model.commit_accepted(32'd3, set);
    set.window = 1;
    model.commit_accepted(32'd6, set);
    model.add_marker(0, 48'd1032, 200);
    bw_report::check(model.run.oldest == 1 && model.run.newest == 4,
                     "deeper epoch opens its slices at once");
    bw_report::check(model.slice_start(4) == 48'd1080 && model.slice_of(48'd1100
                     ) == 4 && model.slice_start(6) == 48'd1144, "slice starts across epochs");
    model.add_marker(1, 48'd1144, 300);
    bw_report::check(
        model.run.oldest == 6 && model.run.newest == 6 &&
                     model.run.close_cycle[1] == 300 && model.run.close_cycle[5] == 300,
        "shallower epoch closes every slice above its depth");
    bw_report::check(model.epoch_of(5) == 1 && model.epoch_of(6) == 2, "epochs of slices");
    $display("window model cases done");
  endtask

  // Work watermark closes, a timeout and a readmission through the model by hand
  task automatic check_watermark();
    bw_ref_model   model;
    tb_param_set_t set;
    int unsigned   errors_before;
    model = new();
    model.link_timeout = 3000;
    set = tb_default_set();
    set.slice_ticks = 16;
    set.window = 2;
    set.link_mask = 24'h00_0003;
    model.run_started(48'd1000, 32'd0, set, 100);

    // Slice 0 closes once both links have passed 1016, and not before
    model.add_marker(0, 48'd1016, 200);
    model.add_hit(1, 48'd1010, 19'h1, 210);
    bw_report::check(!model.run.close_cycle.exists(0), "slice 0 closed with link 1 inside it");
    model.add_marker(1, 48'd1020, 220);
    bw_report::check(model.run.close_cycle.exists(0) && model.run.close_cycle[0] == 220 &&
                     model.run.close_reason[0] == CLOSE_WATERMARK && model.run.newest == 2,
                     "watermark close of slice 0");

    // A live link's hit for a slice closed by watermark is an error of the model
    errors_before = bw_report::errors;
    bw_report::max_printed = 0;
    model.add_hit(1, 48'd1012, 19'h2, 230);
    bw_report::check(bw_report::errors == errors_before + 1, "stale hit of a live link not flagged");
    bw_report::errors = errors_before;
    bw_report::max_printed = 40;

    // Link 1 takes a newest time 10 ticks behind local time, then only words, so
    // its age runs from 150 cycles before the capture and reaches the timeout last
    model.link_word(0, 300);
    model.link_time_word(0, 48'd1040, 48'd1040, 300);
    model.link_word(1, 300);
    model.link_time_word(1, 48'd1022, 48'd1032, 300);
    model.link_word(1, 900);
    model.link_time_word(1, 48'd1021, 48'd1040, 900);
    model.link_word(1, 2000);
    model.link_word(0, 2500);
    model.add_marker(0, 48'd1040, 2500);
    bw_report::check(model.dead_from(1) == 3150 && model.link_age(1, 3150) == 3000,
                     "age of link 1 from its capture, not from an older time or a word");
    model.step(3149);
    bw_report::check(model.dead_links()[1:0] == 0 && !model.run.close_cycle.exists(1),
                     "link 1 dead too early");
    model.step(3150);
    bw_report::check(model.dead_links()[1:0] == 2'h2 && model.timeouts[1] == 1 &&
                     model.run.close_cycle.exists(1) && model.run.close_cycle[1] == 3150 &&
                     model.run.dead_at_close[1] == 24'h2, "timeout close of slice 1");

    // It resumes, and is readmitted only at the next close
    model.link_word(1, 3400);
    model.step(3401);
    bw_report::check(model.dead_links()[1:0] == 2'h2, "link 1 readmitted before a close");
    model.link_word(0, 3500);
    model.add_marker(0, 48'd1050, 3500);
    bw_report::check(model.run.close_cycle.exists(2) && model.run.dead_at_close[2] == 24'h2 &&
                     model.dead_links()[1:0] == 0 && model.timeouts[1] == 1,
                     "readmission at the close of slice 2");

    // Once readmitted, its old time holds slice 3 open while it sends
    model.link_word(0, 3600);
    model.add_marker(0, 48'd1070, 3600);
    model.step(4423);
    bw_report::check(!model.run.close_cycle.exists(3) && model.dead_links()[1:0] == 0,
                     "slice 3 closed without link 1, or link 1 dead while it sends");

    // Its age is still past the timeout, so the silence limit alone kills it again
    model.step(4424);
    bw_report::check(model.dead_links()[1:0] == 2'h2 && model.timeouts[1] == 2 &&
                     model.run.close_cycle.exists(3) && model.run.dead_at_close[3] == 24'h2,
                     "readmitted link 1 dead again once silent for the limit");
    $display("watermark model cases done");
  endtask

  // Start a model with one 16-tick slice: link 1 has hits at ticks 3, 5 and
  // optionally 7, link 0 one at tick 15, and an idle at the end closes it by depth
  function automatic bw_ref_model slice_model(bit third_hit = 0);
    bw_ref_model   model;
    tb_param_set_t set;
    model = new();
    set = tb_default_set();
    set.slice_ticks = 16;
    set.window = 1;
    set.link_mask = 24'h00_0003;
    set.uplinks = 2;
    model.run_started(48'h0001_0000_0100, 32'hFFFF_FFFF, set, 0);
    model.add_hit(1, 48'h0001_0000_0103, 19'h12345, 10);
    model.add_hit(1, 48'h0001_0000_0105, 19'h00001, 10);
    if (third_hit) model.add_hit(1, 48'h0001_0000_0107, 19'h00777, 11);
    model.add_hit(0, 48'h0001_0000_010F, 19'h7FFFF, 12);
    model.add_marker(0, 48'h0001_0000_0110, 2000);
    return model;
  endfunction

  // Lay out a slice record in format 3 from its blocks, with the trailer filled in
  function automatic bw_record slice_record(bit [31:0] blocks[$], bit [7:0] header_flags,
                                            bit [7:0] flags, int unsigned hits,
                                            bit [23:0] block_mask, int unsigned block_count);
    bw_record record;
    record = new();
    record.uplink = 1;
    record.first_cycle = 2100;
    record.last_cycle = 2110;
    record.items = '{
        32'hF003_0000,
        32'hFFFF_FFFF,
        32'h0000_0100,
        32'h0000_0001,
        {24'h2000_10, header_flags},
        32'h0000_0003,
        32'h0000_0000,
        32'h0000_0000
    };
    foreach (blocks[i]) record.items.push_back(blocks[i]);
    record.items.push_back({4'hE, 20'h0, flags});
    record.items.push_back(hits);
    record.items.push_back(32'h0);
    record.items.push_back(32'h0);
    record.items.push_back({8'h0, block_mask});
    record.items.push_back(32'h0);
    record.items.push_back({16'h0, 8'h0, 8'(block_count)});
    record.items.push_back(32'h0);
    seal(record);
    return record;
  endfunction

  function automatic void seal(bw_record record);
    record.items[record.items.size()-1] = tb_crc32_items(record.items, record.items.size() - 1);
  endfunction

  // Blocks of link 1 (hits at 3 and 5, then a pad) and link 0 (one hit at 15)
  function automatic bit [31:0] link1_block(int index);
    bit [31:0] items[4];
    items = '{32'hC001_0002, {1'b0, 12'd3, 19'h12345}, {1'b0, 12'd5, 19'h00001}, 32'hD000_0000};
    return items[index];
  endfunction

  function automatic bit [31:0] link0_block(int index);
    bit [31:0] items[2];
    items = '{32'hC000_0001, {1'b0, 12'd15, 19'h7FFFF}};
    return items[index];
  endfunction

  function automatic void push_link1(ref bit [31:0] blocks[$]);
    for (int i = 0; i < 4; i++) blocks.push_back(link1_block(i));
  endfunction

  function automatic void push_link0(ref bit [31:0] blocks[$]);
    for (int i = 0; i < 2; i++) blocks.push_back(link0_block(i));
  endfunction

  // Score a record against its model and return the errors raised, printing none
  function automatic int unsigned record_errors(bw_ref_model model, bw_record record,
                                                bit allow_truncation = 0);
    bw_scoreboard  scoreboard;
    int unsigned   errors_before;
    int unsigned   max_printed;
    scoreboard = new(model);
    scoreboard.allow_truncation = allow_truncation;
    errors_before = bw_report::errors;
    max_printed = bw_report::max_printed;
    bw_report::max_printed = 0;
    scoreboard.add(record);
    bw_report::max_printed = max_printed;
    errors_before = bw_report::errors - errors_before;
    bw_report::errors -= errors_before;
    return errors_before;
  endfunction

  // Feed the scoreboard records built by hand, then corrupted copies
  task automatic check_scoreboard();
    bw_ref_model model;
    bw_scoreboard scoreboard;
    bw_record record;
    bit [31:0] blocks[$];
    int unsigned errors;
    longint unsigned late_cycle;

    // Blocks in either order are accepted and every hit is matched
    model = slice_model();
    push_link1(blocks);
    push_link0(blocks);
    record = slice_record(blocks, 8'h02, 8'h02, 3, 24'h3, 2);
    bw_report::check(record_errors(model, record) == 0, "hand-built record rejected");
    bw_report::check(model.hits[0].found && model.hits[1].found && model.hits[2].found,
                     "hand-built record hits not matched");
    bw_report::check(!model.run.record_early[0], "record after the close taken as early");
    blocks.delete();
    push_link0(blocks);
    push_link1(blocks);
    model = slice_model();
    bw_report::check(record_errors(model, slice_record(blocks, 8'h02, 8'h02, 3, 24'h3, 2)) == 0,
                     "blocks in ascending order rejected");

    // A corrupted payload is caught twice, by the CRC and the hit match
    model  = slice_model();
    record = slice_record(blocks, 8'h02, 8'h02, 3, 24'h3, 2);
    record.items[14][0] = ~record.items[14][0];
    errors = record_errors(model, record);
    bw_report::check(errors == 2, $sformatf("corrupted record gave %0d errors", errors));

    // Each wrong field is caught with the CRC resealed
    for (int fault = 0; fault < 12; fault++) begin
      int trailer;
      model = slice_model();
      record = slice_record(blocks, 8'h02, 8'h02, 3, 24'h3, 2);
      trailer = record.items.size() - TbTrailerItems;
      case (fault)
        0: record.items[0][23:16] = 8'h02;
        1: record.items[6] = 32'h0000_0003;
        2: record.items[7] = 32'h0000_0001;
        3: record.items[8][24] = 1'b1;
        4: record.items[trailer+4] = 32'h0000_0001;
        5: record.items[trailer+5] = 32'h0000_0002;
        6: record.items[trailer+6] = 32'h0000_0003;
        7: record.items[trailer+1] = 32'd4;
        8: record.items[4][7:0] = 8'h04;
        9: begin
          blocks.delete();
          push_link1(blocks);
          push_link1(blocks);
          record = slice_record(blocks, 8'h02, 8'h02, 4, 24'h2, 2);
        end
        10: begin
          blocks.delete();
          push_link1(blocks);
          record = slice_record(blocks, 8'h02, 8'h02, 2, 24'h2, 1);
        end
        default: begin
          record.items.delete(trailer + 5);
          record.items.delete(trailer + 4);
        end
      endcase
      seal(record);
      errors = record_errors(model, record);
      bw_report::check(errors != 0, $sformatf("corrupted record %0d was accepted", fault));
      blocks.delete();
      push_link0(blocks);
      push_link1(blocks);
    end

    // An early record may show fewer flags in H4 than in T0, a late one may not
    model = slice_model();
    record = slice_record(blocks, 8'h00, 8'h02, 3, 24'h3, 2);
    record.first_cycle = 1900;
    bw_report::check(record_errors(model, record) == 0,
                     "early record with the depth flag in T0 only");
    bw_report::check(model.run.record_early[0], "early record not seen as early");
    model = slice_model();
    record = slice_record(blocks, 8'h00, 8'h02, 3, 24'h3, 2);
    // Start the late record well after the depth-close allowance of every close
    late_cycle = 0;
    foreach (model.run.close_cycle[k]) begin
      if (model.run.close_cycle[k] > late_cycle) late_cycle = model.run.close_cycle[k];
    end
    late_cycle += model.depth_close_allowance_cycles + model.tracker_latency_cycles + 500;
    record.first_cycle = late_cycle;
    record.last_cycle = late_cycle + 10;
    bw_report::check(record_errors(model, record) != 0, "late record without its flag in H4");

    // A truncation after the start keeps whole blocks and counts the rest in T1
    blocks.delete();
    push_link1(blocks);
    model = slice_model(1);
    bw_report::check(record_errors(model, slice_record(blocks, 8'h02, 8'h03, 3, 24'h2, 1), 1) == 0,
                     "late truncation with a sent prefix of link 1 and link 0 discarded");
    model = slice_model(1);
    bw_report::check(record_errors(model, slice_record(blocks, 8'h02, 8'h03, 1, 24'h2, 1), 1) != 0,
                     "late truncation with T1 below the hits sent");
    model = slice_model(1);
    bw_report::check(record_errors(model, slice_record(blocks, 8'h02, 8'h03, 5, 24'h2, 1), 1) != 0,
                     "late truncation with T1 above the hits sent and discarded");
    model = slice_model(1);
    bw_report::check(record_errors(model, slice_record(blocks, 8'h02, 8'h02, 2, 24'h2, 1)) != 0,
                     "untruncated record missing the last hit of link 1");
    blocks.delete();
    blocks = '{32'hC001_0002, {1'b0, 12'd3, 19'h12345}, {1'b0, 12'd7, 19'h00777}, 32'hD000_0000};
    model = slice_model(1);
    bw_report::check(record_errors(model, slice_record(blocks, 8'h02, 8'h03, 3, 24'h2, 1), 1) != 0,
                     "late truncation with a hit missing inside the block");
    blocks.delete();
    push_link1(blocks);
    model = slice_model(1);
    bw_report::check(record_errors(model, slice_record(blocks, 8'h03, 8'h03, 3, 24'h2, 1), 1) != 0,
                     "slice truncated at its start with a block");
    blocks.delete();
    model = slice_model(1);
    bw_report::check(record_errors(model, slice_record(blocks, 8'h03, 8'h03, 4, 24'h0, 0), 1) == 0,
                     "slice truncated at its start without blocks");
    $display("scoreboard cases done");
  endtask

  initial begin
    string name;
    name = "tb_env_selftest";
    void'($value$plusargs("TEST_NAME=%s", name));
    $display("%s: environment self-test", name);
    check_crcs();
    check_source(64.0, 1.0, 64.0, 1.0, 1);
    check_source(40.0, 4.0, 200.0, 9.0, 2);
    check_source(34.0, 1.0, 6.0, 1.0, 1);
    check_frames();
    check_model();
    check_watermark();
    check_scoreboard();
    if (bw_report::errors == 0 && bw_report::checks > 0 && bw_sva_pkg::failures == 0) begin
      $display("%0d checks", bw_report::checks);
      $display("TEST PASSED: %s", name);
    end else $fatal(1, "%s: %0d errors", name, bw_report::errors);
    $finish;
  end
endmodule
