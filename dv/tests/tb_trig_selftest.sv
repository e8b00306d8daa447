// Trigger and event model self-test without the design

`timescale 1ps / 1ps

module tb_trig_selftest;
  import bw_tb_pkg::*;

  localparam tb_time_t Start = 48'h0000_0000_1000;

  // Admission bounds a case sets by hand: a page may have run out, the slice
  // may have opened truncated, or overload alone may have truncated it
  class bw_case_admission extends bw_event_admission;
    bit lack_page;
    bit whole;
    bit overload;

    virtual function bit may_truncate(int k, longint unsigned until_cycle);
      return lack_page || whole || overload;
    endfunction

    virtual function bit may_lack_page(int k, longint unsigned until_cycle);
      return lack_page;
    endfunction

    virtual function bit truncated_whole(int k);
      return whole;
    endfunction
  endclass

  bw_ref_model model;
  bw_clock_state clock;

  function automatic tb_param_set_t triggered_set();
    tb_param_set_t set;
    set = tb_default_set();
    set.slice_ticks = 64;
    set.window = 2;
    set.link_mask = 24'h00_0003;
    set.mode = 1'b1;
    set.trigger_before = 16;
    set.trigger_after = 48;
    set.uplinks = 2;
    return set;
  endfunction

  function automatic tb_trigger_msg_t message(tb_time_t trigger_time, longint unsigned cycle,
                                              tb_time_t local_time);
    tb_trigger_msg_t result;
    result.trigger_time = trigger_time;
    result.cycle = cycle;
    result.local_time = local_time;
    return result;
  endfunction

  // Lay out an event record in format 3 from its blocks, with the trailer filled in
  function automatic bw_record event_layout(bit [31:0] blocks[$], bit [23:0] block_mask,
                                            int unsigned hits, int unsigned block_count);
    bw_record record;
    record = new();
    record.uplink = 1;
    record.first_cycle = 3000;
    record.last_cycle = 3010;
    record.items = '{
        32'hF103_0000,
        32'h0000_0000,
        Start[31:0] + 32'd48,
        {6'h0, 10'd16, 16'h0},
        {1'b1, 3'd2, 7'h0, 13'd65, 8'h02},
        32'h0000_0003,
        {8'h0, block_mask},
        32'h0000_0000
    };
    foreach (blocks[i]) record.items.push_back(blocks[i]);
    record.items.push_back(32'hE000_0002);
    record.items.push_back(hits);
    record.items.push_back(32'h0);
    record.items.push_back(32'h0);
    record.items.push_back({8'h0, block_mask});
    record.items.push_back(32'h0);
    record.items.push_back(block_count);
    record.items.push_back(32'h0);
    seal(record);
    return record;
  endfunction

  function automatic void seal(bw_record record);
    record.items[record.items.size()-1] = tb_crc32_items(record.items, record.items.size() - 1);
  endfunction

  // Build the event of a trigger at the start of slice 1, as the specification lays it out
  function automatic bw_record event_record();
    bit [31:0] blocks[$];
    blocks = '{
        {1'b0, 12'd12, 19'h11111},
        {1'b0, 12'd22, 19'h22222},
        32'hC000_0002,
        32'hD000_0000,
        {1'b0, 12'd52, 19'h44444},
        32'hC001_0001
    };
    return event_layout(blocks, 24'h3, 3, 2);
  endfunction

  // Start a triggered run with four hits, then close its first three slices
  function automatic bw_event_model triggered_run();
    bw_event_model events;
    model = new();
    clock = new();
    clock.cycle = 1000;
    events = new(model, clock);
    model.run_started(Start, 32'd0, triggered_set(), 100);
    events.run_started(100);
    model.add_hit(0, Start + 60, 19'h11111, 200);
    model.add_hit(0, Start + 70, 19'h22222, 210);
    model.add_hit(0, Start + 130, 19'h33333, 220);
    model.add_hit(1, Start + 100, 19'h44444, 230);
    events.trigger_sent(message(Start + 64, 500, Start + 80));
    model.add_marker(0, Start + 64 * 5, 2000);
    model.add_marker(1, Start + 64 * 5, 2000);
    return events;
  endfunction

  // Feed a record, end the run and count the errors raised, printing none
  function automatic int unsigned errors_of(bw_event_model events, bw_record record);
    int unsigned errors_before;
    int unsigned max_printed;
    errors_before = bw_report::errors;
    max_printed = bw_report::max_printed;
    bw_report::max_printed = 0;
    events.add(record);
    events.check_run_end();
    bw_report::max_printed = max_printed;
    errors_before = bw_report::errors - errors_before;
    bw_report::errors -= errors_before;
    return errors_before;
  endfunction

  // Check a hand-built event, then corrupted copies of it
  task automatic check_event_record();
    bw_event_model events;
    bw_record record;
    int unsigned errors;
    events = triggered_run();
    events.add(event_record());
    bw_report::check(events.accepted == 1 && model.hits[0].found && model.hits[1].found &&
                     !model.hits[2].found && model.hits[3].found, "hand-built event not matched");

    // Corrupt one field at a time, each in a fresh run
    for (int fault = 0; fault < 11; fault++) begin
      int trailer;
      events = triggered_run();
      record = event_record();
      trailer = record.items.size() - TbTrailerItems;
      case (fault)
        0: record.items[8][19] = ~record.items[8][19];
        1: record.items[3][16] = 1'b1;
        2: record.items[4][8] = 1'b0;
        3: record.items[trailer][4] = 1'b1;
        4: record.items[1] = 32'd1;
        5: record.items[13] = 32'hC002_0001;
        6: record.items[0][23:16] = 8'h02;
        7: record.items[trailer+4] = 32'h0000_0001;
        8: record.items[trailer+5] = 32'h0000_0002;
        9: record.items[trailer+6] = 32'h0000_0003;
        default: begin
          bit [31:0] blocks[$];
          blocks = '{record.items[8], record.items[9], record.items[10], record.items[11]};
          record = event_layout(blocks, 24'h1, 2, 1);
        end
      endcase
      seal(record);
      errors = errors_of(events, record);
      bw_report::check(errors != 0, $sformatf("corrupted event %0d was accepted", fault));
    end

    // A wrong CRC alone
    events = triggered_run();
    record = event_record();
    record.items[record.items.size()-1] ^= 32'h1;
    bw_report::check(errors_of(events, record) == 1, "event CRC error not caught once");

    // A hit in one event and not in an overlapping one
    events = triggered_run();
    events.trigger_sent(message(Start + 64, 510, Start + 82));
    events.add(event_record());
    begin
      bit [31:0] blocks[$];
      blocks = '{{1'b0, 12'd52, 19'h44444}, 32'hC001_0001};
      record = event_layout(blocks, 24'h2, 1, 1);
    end
    record.items[1] = 32'd1;
    seal(record);
    bw_report::check(errors_of(events, record) >= 1, "hit missing from the second event accepted");
    $display("event record cases done");
  endtask

  // Start a triggered run with three hits of link 0 in slice 1 and a trigger whose
  // window holds them, then close the slice
  function automatic bw_event_model cut_run(bw_case_admission admission);
    bw_event_model events;
    model = new();
    clock = new();
    clock.cycle = 1000;
    events = new(model, clock);
    events.admission = admission;
    model.run_started(Start, 32'd0, triggered_set(), 100);
    events.run_started(100);
    model.add_hit(0, Start + 70, 19'h11111, 200);
    model.add_hit(0, Start + 80, 19'h22222, 210);
    model.add_hit(0, Start + 90, 19'h33333, 220);
    events.trigger_sent(message(Start + 70, 500, Start + 80));
    model.add_marker(0, Start + 64 * 5, 2000);
    model.add_marker(1, Start + 64 * 5, 2000);
    return events;
  endfunction

  // Build that trigger's event with the chosen hits of link 0 and the truncated flag
  function automatic bw_record cut_event(bit [2:0] shown);
    bw_record record;
    bit [31:0] blocks[$];
    int unsigned count;
    bit [18:0] payloads[3];
    payloads = '{19'h11111, 19'h22222, 19'h33333};
    count = 0;
    for (int i = 0; i < 3; i++)
    if (shown[i]) begin
      blocks.push_back({1'b0, 12'(16 + 10 * i), payloads[i]});
      count++;
    end
    blocks.push_back({4'hC, 12'h0, 16'(count)});
    if (blocks.size() % 2 != 0) blocks.push_back(32'hD000_0000);
    record = event_layout(blocks, 24'h1, count, 1);
    record.items[2] = Start[31:0] + 32'd54;
    record.items[4][7:0] = 8'h03;
    record.items[record.items.size()-TbTrailerItems] = 32'hE000_0003;
    seal(record);
    return record;
  endfunction

  // A triggered slice truncated for want of a page keeps, on each link, the
  // hits placed before the truncation, and nothing else
  task automatic check_cut_slices();
    bw_event_model events;
    bw_case_admission admission;
    int unsigned errors;
    int unsigned printed;

    // The first two hits placed, the third cut
    admission = new();
    admission.lack_page = 1;
    events = cut_run(admission);
    errors = errors_of(events, cut_event(3'b011));
    bw_report::check(errors == 0 && model.hits[0].found && model.hits[1].found &&
                     !model.hits[2].found && events.cut_seen.exists(1) &&
                     events.cut_side(1, 0, 0) == 1 && events.cut_side(1, 0, 2) == 2,
                     $sformatf("slice cut after two hits: %0d errors", errors));
    errors = bw_report::errors;
    events.check_no_overload();
    bw_report::check(bw_report::errors == errors, "a cut for want of a page was taken for overload");
    bw_report::errors = errors;

    // The same event where no page can have run out
    admission = new();
    admission.overload = 1;
    events = cut_run(admission);
    errors = errors_of(events, cut_event(3'b011));
    bw_report::check(errors != 0, "hits of a slice truncated with pages to spare accepted");

    // A later hit sent where an earlier one is missing
    admission = new();
    admission.lack_page = 1;
    events = cut_run(admission);
    errors = errors_of(events, cut_event(3'b110));
    bw_report::check(errors != 0, "hits of a cut slice that are not a prefix accepted");

    // Hits of a slice that opened truncated
    admission = new();
    admission.lack_page = 1;
    admission.whole = 1;
    events = cut_run(admission);
    errors = errors_of(events, cut_event(3'b011));
    bw_report::check(errors != 0, "hits of a slice truncated at its open accepted");

    // A slice truncated whole by overload, in a run that never entered overload
    admission = new();
    admission.overload = 1;
    events = cut_run(admission);
    errors = errors_of(events, cut_event(3'b000));
    bw_report::check(errors == 0, $sformatf("slice truncated by overload: %0d errors", errors));
    errors = bw_report::errors;
    printed = bw_report::max_printed;
    bw_report::max_printed = 0;
    events.check_no_overload();
    bw_report::max_printed = printed;
    bw_report::check(bw_report::errors == errors + 1,
                     "a truncation that only overload explains passed a run without overload");
    bw_report::errors = errors;
    $display("cut slice cases done");
  endtask

  // Trigger outcomes: late, ignored in a streaming epoch, clipped, overflowed
  task automatic check_outcomes();
    bw_event_model events;
    tb_param_set_t streaming;
    tb_param_set_t triggered;
    bw_trigger trigger;
    model = new();
    clock = new();
    clock.cycle = 1000;
    events = new(model, clock);
    streaming = tb_default_set();
    streaming.slice_ticks = 64;
    streaming.window = 2;
    streaming.link_mask = 24'h00_0003;
    triggered = triggered_set();
    model.run_started(Start, 32'd0, streaming, 100);
    events.run_started(100);
    model.commit_accepted(32'd4, triggered);

    // Late, then one ignored in a streaming slice
    events.trigger_sent(message(Start + 10, 200, Start + 2100));
    bw_report::check(events.late == 1, "trigger 2,090 ticks old not late");
    events.trigger_sent(message(Start + 200, 210, Start + 2100));
    model.add_marker(0, Start + 64 * 40, 300);
    events.resolve_pending();
    bw_report::check(events.ignored == 1 && events.accepted == 0, $sformatf(
                     "streaming trigger: ignored %0d accepted %0d", events.ignored, events.accepted
                     ));

    // Clipped at the streaming slice before the epoch
    trigger = new();
    trigger.trigger_time = Start + 64 * 4 + 5;
    events.compute_window(trigger);
    bw_report::check(
        trigger.clipped && trigger.window_start == Start + 64 * 4 &&
                     trigger.window_end == Start + 64 * 4 + 53 && trigger.first_slice == 4 &&
                     trigger.last_slice == 4,
        $sformatf(
        "window at the epoch start: %0h to %0h, clipped %0d",
        trigger.window_start,
        trigger.window_end,
        trigger.clipped
        ));

    // A window straddling slices 5 and 6
    trigger.trigger_time = Start + 64 * 6 + 3;
    events.compute_window(trigger);
    bw_report::check(!trigger.clipped && trigger.first_slice == 5 && trigger.last_slice == 6 &&
                     trigger.window_start == Start + 64 * 6 - 13, "window across slices 5 and 6");

    // Sixty-five open windows: the last overflows
    model = new();
    events = new(model, clock);
    model.run_started(Start, 32'd0, triggered_set(), 100);
    events.run_started(100);
    for (int i = 0; i < 65; i++) events.trigger_sent(message(Start + 20, 200 + i, Start + 20));
    events.resolve_pending();
    bw_report::check(events.overflowed == 1 && events.triggers[64].outcome == TRIG_OVERFLOWED &&
                     events.triggers[63].outcome == TRIG_ACCEPTED, $sformatf(
                     "65 pending triggers: %0d overflowed", events.overflowed));

    // The same with the windows closed: the count is open until the events say
    model = new();
    events = new(model, clock);
    model.run_started(Start, 32'd0, triggered_set(), 100);
    events.run_started(100);
    model.run.close_cycle[0] = 150;
    model.run.close_cycle[1] = 160;
    for (int i = 0; i < 65; i++) events.trigger_sent(message(Start + 20, 200 + i, Start + 20));
    events.resolve_pending();
    bw_report::check(events.overflowed == 0 && events.triggers[64].outcome == TRIG_PENDING,
                     "65th trigger decided before any event was seen");
    events.resolve_all();
    bw_report::check(events.overflowed == 1 && events.decided_by_stream == 1 &&
                     events.triggers[64].outcome == TRIG_OVERFLOWED, $sformatf(
                     "65th trigger with no event 64: %0d overflowed", events.overflowed));
    $display("trigger outcome cases done");
  endtask

  // Two triggers at one time, the first judged with 64 pending and the second
  // after ten events have started: the first is the one dropped, although
  // the one event left for the pair carries the first trigger's window too
  task automatic check_twins();
    bw_event_model events;
    bw_record record;
    int unsigned errors;
    int first;
    events = triggered_run();
    for (int i = 1; i < 64; i++) events.trigger_sent(message(Start + 64, 2100 + i, Start + 80));
    first = events.triggers.size();
    events.trigger_sent(message(Start + 64, 2200, Start + 80));
    events.trigger_sent(message(Start + 64, 2400, Start + 80));
    clock.cycle = 100_000;

    // Send the 64 events of the full queue, ten of them before the second twin
    for (int e = 0; e < 64; e++) begin
      record = event_record();
      record.items[1] = e;
      record.first_cycle = (e < 10) ? 2300 : 3000 + 20 * e;
      record.last_cycle = record.first_cycle + 10;
      seal(record);
      events.add(record);
    end

    // One more event for the pair, with flag 5 for the drop
    record = event_record();
    record.items[1] = 64;
    record.items[4][5] = 1'b1;
    record.items[record.items.size()-TbTrailerItems][5] = 1'b1;
    record.first_cycle = 5000;
    record.last_cycle = 5010;
    seal(record);
    errors = errors_of(events, record);
    bw_report::check(errors == 0 && events.triggers[first].outcome == TRIG_OVERFLOWED &&
                     events.triggers[first+1].outcome == TRIG_ACCEPTED &&
                     events.triggers[first+1].event_id == 64 && events.twin_drops == 1,
                     $sformatf(
                     "twins: %0d errors, first %s, second %s as event %0d, %0d twin drops",
                     errors,
                     events.triggers[first].outcome.name(),
                     events.triggers[first+1].outcome.name(),
                     events.triggers[first+1].event_id,
                     events.twin_drops
                     ));
    $display("twin trigger case done");
  endtask

  initial begin
    string name;
    name = "tb_trig_selftest";
    void'($value$plusargs("TEST_NAME=%s", name));
    $display("%s: trigger model self-test", name);
    check_event_record();
    check_outcomes();
    check_twins();
    check_cut_slices();
    if (bw_report::errors == 0 && bw_report::checks > 0) begin
      $display("%0d checks", bw_report::checks);
      $display("TEST PASSED: %s", name);
    end else $fatal(1, "%s: %0d errors", name, bw_report::errors);
    $finish;
  end
endmodule
