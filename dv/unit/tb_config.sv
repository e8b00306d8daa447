// Register path testbench

module tb_config;
  import bw_pkg::*;
  import config_model_pkg::*;
  import config_apb_pkg::*;

  localparam realtime ClkHalf = 0.8333;

  // Clocks and reset pins
  realtime pclk_half = 2.5;
  logic clk = 1'b0;
  logic pclk = 1'b0;
  logic rst_n_pin = 1'b1;
  logic presetn_pin = 1'b1;
  logic core_rst_n;
  logic apb_rst_n;

  always #(ClkHalf) clk = ~clk;
  always #(pclk_half) pclk = ~pclk;

  // APB
  config_apb_if apb_bus (.pclk(pclk));
  config_apb_master apb;
  logic irq;

  // Core side
  logic apb_cfg_req_valid;
  reg_req_t apb_cfg_req;
  logic cfg_apb_rsp_valid;
  reg_rsp_t cfg_apb_rsp;
  logic cfg_st_start;
  run_start_t cfg_st_run;
  cfg_set_t cfg_st_set;
  logic cfg_st_stop;
  logic cfg_bm_restart;
  logic cfg_st_arm_valid;
  arm_req_t cfg_st_arm;
  logic st_cfg_arm_done;
  logic st_cfg_arm_accepted;
  reason_e st_cfg_arm_reason;
  st_status_t st_cfg_status;
  logic cfg_tbase_load;
  tick_time_t cfg_tbase_time;
  logic [31:0] cfg_wm_link_timeout;
  logic [31:0] cfg_trig_latency;
  logic cfg_mon_req_valid;
  reg_req_t cfg_mon_req;
  logic mon_cfg_rsp_valid;
  reg_rsp_t mon_cfg_rsp;
  logic [3:0] cfg_mon_irq_events;
  logic mon_irq;

  // Monitor sources
  rx_counters_t [NumLinks-1:0] rx_mon_counters;
  rx_events_t [NumLinks-1:0] rx_mon_events;
  logic [1:0] rtr_mon_valid;
  hit_event_t [1:0] rtr_mon_event;
  logic [1:0] pa_mon_valid;
  hit_event_t [1:0] pa_mon_event;
  logic [NumUplinks-1:0] fmt_mon_trunc_valid;
  trunc_count_t [NumUplinks-1:0] fmt_mon_trunc;
  occupancy_t bm_occupancy;
  ecc_event_t bm_mon_ecc;
  logic st_mon_latency_valid;
  logic [31:0] st_mon_latency_ticks;
  logic [NumLinks-1:0] wm_mon_timeout;
  logic tbase_tick;

  // Watermark, admission and trigger sources
  link_mask_t wm_cfg_dead_mask;
  logic adm_cfg_overload;
  link_mask_t adm_cfg_hold;
  logic st_cfg_trig_busy;
  adm_events_t adm_events_drive;
  trig_events_t trig_events_drive;
  link_mask_t timeout_inject;
  adm_events_t adm_events_inject;
  trig_events_t trig_events_inject;
  adm_events_t adm_mon_events;
  trig_events_t trig_mon_events;
  link_mask_t wm_mon_timeout_in;
  bit inject_armed = 1'b0;
  logic mon_req_take;


  bw_reset_sync u_core_reset_sync (
      .clk(clk),
      .arst_n(rst_n_pin),
      .rst_n_sync(core_rst_n)
  );

  bw_reset_sync u_apb_reset_sync (
      .clk(pclk),
      .arst_n(presetn_pin),
      .rst_n_sync(apb_rst_n)
  );

  bw_apb_bridge u_apb_bridge (
      .pclk(pclk),
      .presetn(apb_rst_n),
      .paddr(apb_bus.paddr),
      .psel(apb_bus.psel),
      .penable(apb_bus.penable),
      .pwrite(apb_bus.pwrite),
      .pwdata(apb_bus.pwdata),
      .pstrb(apb_bus.pstrb),
      .pprot(apb_bus.pprot),
      .prdata(apb_bus.prdata),
      .pready(apb_bus.pready),
      .pslverr(apb_bus.pslverr),
      .clk(clk),
      .rst_n(core_rst_n),
      .apb_cfg_req_valid(apb_cfg_req_valid),
      .apb_cfg_req(apb_cfg_req),
      .cfg_apb_rsp_valid(cfg_apb_rsp_valid),
      .cfg_apb_rsp(cfg_apb_rsp)
  );

  bw_config u_config (
      .clk(clk),
      .rst_n(core_rst_n),
      .apb_cfg_req_valid(apb_cfg_req_valid),
      .apb_cfg_req(apb_cfg_req),
      .cfg_apb_rsp_valid(cfg_apb_rsp_valid),
      .cfg_apb_rsp(cfg_apb_rsp),
      .cfg_st_start(cfg_st_start),
      .cfg_st_run(cfg_st_run),
      .cfg_st_set(cfg_st_set),
      .cfg_st_stop(cfg_st_stop),
      .cfg_bm_restart(cfg_bm_restart),
      .cfg_st_arm_valid(cfg_st_arm_valid),
      .cfg_st_arm(cfg_st_arm),
      .st_cfg_arm_done(st_cfg_arm_done),
      .st_cfg_arm_accepted(st_cfg_arm_accepted),
      .st_cfg_arm_reason(st_cfg_arm_reason),
      .st_cfg_status(st_cfg_status),
      .cfg_tbase_load(cfg_tbase_load),
      .cfg_tbase_time(cfg_tbase_time),
      .cfg_wm_link_timeout(cfg_wm_link_timeout),
      .cfg_trig_latency(cfg_trig_latency),
      .cfg_mon_req_valid(cfg_mon_req_valid),
      .cfg_mon_req(cfg_mon_req),
      .mon_cfg_rsp_valid(mon_cfg_rsp_valid),
      .mon_cfg_rsp(mon_cfg_rsp),
      .cfg_mon_irq_events(cfg_mon_irq_events),
      .bm_cfg_occupancy(bm_occupancy),
      .wm_cfg_dead_mask(wm_cfg_dead_mask),
      .adm_cfg_overload(adm_cfg_overload),
      .adm_cfg_hold(adm_cfg_hold),
      .st_cfg_trig_busy(st_cfg_trig_busy)
  );

  bw_monitor u_monitor (
      .clk(clk),
      .rst_n(core_rst_n),
      .cfg_mon_req_valid(cfg_mon_req_valid),
      .cfg_mon_req(cfg_mon_req),
      .mon_cfg_rsp_valid(mon_cfg_rsp_valid),
      .mon_cfg_rsp(mon_cfg_rsp),
      .cfg_mon_irq_events(cfg_mon_irq_events),
      .rx_mon_counters(rx_mon_counters),
      .rx_mon_events(rx_mon_events),
      .rtr_mon_valid(rtr_mon_valid),
      .rtr_mon_event(rtr_mon_event),
      .pa_mon_valid(pa_mon_valid),
      .pa_mon_event(pa_mon_event),
      .fmt_mon_trunc_valid(fmt_mon_trunc_valid),
      .fmt_mon_trunc(fmt_mon_trunc),
      .bm_mon_occupancy(bm_occupancy),
      .bm_mon_ecc(bm_mon_ecc),
      .st_mon_latency_valid(st_mon_latency_valid),
      .st_mon_latency_ticks(st_mon_latency_ticks),
      .wm_mon_timeout(wm_mon_timeout_in),
      .adm_mon_events(adm_mon_events),
      .trig_mon_events(trig_mon_events),
      .tbase_mon_tick(tbase_tick),
      .mon_irq(mon_irq)
  );

  // Raise the injected events in the cycle the configuration unit registers a monitor request,
  // so that they reach the interrupt status in the cycle that request acts in the monitor
  assign mon_req_take = u_config.mon_req;
  assign wm_mon_timeout_in =
      wm_mon_timeout | ((inject_armed && mon_req_take) ? timeout_inject : '0);
  assign adm_mon_events =
      adm_events_drive | ((inject_armed && mon_req_take) ? adm_events_inject : '0);
  assign trig_mon_events =
      trig_events_drive | ((inject_armed && mon_req_take) ? trig_events_inject : '0);

  bw_sync u_irq_sync (
      .clk(pclk),
      .rst_n(apb_rst_n),
      .d(mon_irq),
      .q(irq)
  );

  // Answer as the slice table

  int arm_count = 0;
  int start_count = 0;
  int stop_count = 0;
  int restart_count = 0;
  int load_count = 0;
  arm_req_t last_arm;
  run_start_t last_run;
  cfg_set_t last_start_set;
  tick_time_t last_load_time;
  int stub_delay = 2;
  bit stub_accept = 1'b1;
  bit stub_open_target = 1'b1;
  reason_e stub_reason = REASON_NONE;
  int arm_countdown = -1;
  int drain_countdown = -1;
  int stub_set_epoch = -1;

  always @(posedge clk or negedge core_rst_n) begin
    if (!core_rst_n) begin
      st_cfg_arm_done <= 1'b0;
      st_cfg_arm_accepted <= 1'b0;
      st_cfg_arm_reason <= REASON_NONE;
      st_cfg_status <= '0;
      arm_countdown   = -1;
      drain_countdown = -1;
    end else begin
      st_cfg_arm_done <= 1'b0;
      if (stub_set_epoch >= 0) begin
        st_cfg_status.opened_epoch <= 16'(stub_set_epoch);
        stub_set_epoch = -1;
      end
      if (cfg_st_arm_valid) begin
        arm_count++;
        last_arm = cfg_st_arm;
        arm_countdown = stub_delay;
      end else if (arm_countdown > 0) begin
        arm_countdown--;
      end
      if (arm_countdown == 0) begin
        arm_countdown = -1;
        st_cfg_arm_done <= 1'b1;
        st_cfg_arm_accepted <= stub_accept;
        st_cfg_arm_reason <= stub_accept ? REASON_NONE : stub_reason;
        if (stub_accept && stub_open_target) begin
          st_cfg_status.opened_epoch <= st_cfg_status.opened_epoch + 1'b1;
          st_cfg_status.newest_slice_id <= last_arm.target;
        end
      end
      if (cfg_tbase_load) begin
        load_count++;
        last_load_time = cfg_tbase_time;
      end
      if (cfg_st_start) begin
        start_count++;
        last_run = cfg_st_run;
        last_start_set = cfg_st_set;
        st_cfg_status.running <= 1'b1;
        st_cfg_status.drained <= 1'b0;
        st_cfg_status.opened_epoch <= '0;
        st_cfg_status.newest_slice_id <= cfg_st_run.first_slice_id;
        st_cfg_status.open_count <= cfg_st_set.depth;
      end
      if (cfg_bm_restart) begin
        restart_count++;
      end
      if (cfg_st_stop) begin
        stop_count++;
        st_cfg_status.running <= 1'b0;
        drain_countdown = 30;
      end else if (drain_countdown > 0) begin
        drain_countdown--;
      end
      if (drain_countdown == 0) begin
        drain_countdown = -1;
        st_cfg_status.drained <= 1'b1;
        st_cfg_status.open_count <= '0;
      end
    end
  end

  task automatic clk_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // Pick a pclk period between half and ten times the clk period
  task automatic pick_ratio(input string phase);
    realtime choices[6] = '{0.41, 0.61, 1.3, 2.5, 4.1, 8.3};
    pclk_half = choices[$urandom_range(5)];
    $display("[%0t] %s: pclk period %.2f ns, clk period %.2f ns", $realtime, phase, 2 * pclk_half,
             2 * ClkHalf);
    repeat (4) @(posedge pclk);
  endtask

  // Monitor model

  longint unsigned model_placed[NumLinks];
  longint unsigned model_stale[NumLinks];
  longint unsigned model_masked[NumLinks];
  longint unsigned model_truncated[NumLinks];
  longint unsigned model_prerun[NumLinks];
  longint unsigned model_timeouts[NumLinks];
  longint unsigned model_hist[16];
  bit hist_enable = 1'b0;
  bit tick_enable = 1'b0;

  task automatic quiet_sources();
    rtr_mon_valid <= '0;
    pa_mon_valid <= '0;
    fmt_mon_trunc_valid <= '0;
    wm_mon_timeout <= '0;
    rx_mon_events <= '0;
    bm_mon_ecc <= '0;
    st_mon_latency_valid <= 1'b0;
  endtask

  initial begin
    rx_mon_counters = '0;
    rx_mon_events = '0;
    rtr_mon_valid = '0;
    rtr_mon_event = '0;
    pa_mon_valid = '0;
    pa_mon_event = '0;
    fmt_mon_trunc_valid = '0;
    fmt_mon_trunc = '0;
    bm_occupancy = '{used: 0, free: 8192, lost: 0};
    bm_mon_ecc = '0;
    st_mon_latency_valid = 1'b0;
    st_mon_latency_ticks = '0;
    wm_mon_timeout = '0;
    tbase_tick = 1'b0;
    wm_cfg_dead_mask = '0;
    adm_cfg_overload = 1'b0;
    adm_cfg_hold = '0;
    st_cfg_trig_busy = 1'b0;
    adm_events_drive = '0;
    trig_events_drive = '0;
    timeout_inject = '0;
    adm_events_inject = '0;
    trig_events_inject = '0;
  end

  // Tick once every 15 cycles, and count histogram bins while enabled
  int tick_phase = 0;
  always @(posedge clk) begin
    tick_phase = (tick_phase == 14) ? 0 : tick_phase + 1;
    tbase_tick <= (tick_phase == 14) && tick_enable;
    if (tbase_tick && hist_enable) begin
      model_hist[(bm_occupancy.used>=8192)?15 : (bm_occupancy.used>>9)&15]++;
    end
  end

  function automatic void clear_model();
    for (int link = 0; link < NumLinks; link++) begin
      model_placed[link] = 0;
      model_stale[link] = 0;
      model_masked[link] = 0;
      model_truncated[link] = 0;
      model_prerun[link] = 0;
      model_timeouts[link] = 0;
    end
    for (int bin = 0; bin < 16; bin++) begin
      model_hist[bin] = 0;
    end
  endfunction

  function automatic int unsigned pick_link(int unsigned pool[$]);
    return pool[$urandom_range(pool.size()-1)];
  endfunction

  // Drive random events from every source, on links taken from a small pool
  task automatic drive_events(input int cycles, input int unsigned pool[$]);
    drop_e rtr_outcomes[4] = '{DROP_STALE, DROP_MASKED, DROP_TRUNCATED, DROP_PRERUN};
    for (int cycle = 0; cycle < cycles; cycle++) begin
      @(posedge clk);
      for (int port = 0; port < 2; port++) begin
        int unsigned link = pick_link(pool);
        drop_e outcome = rtr_outcomes[$urandom_range(3)];
        bit valid = ($urandom_range(99) < 70);
        rtr_mon_valid[port] <= valid;
        rtr_mon_event[port] <= '{link: LinkW'(link), outcome: outcome};
        if (valid) begin
          case (outcome)
            DROP_STALE: model_stale[link]++;
            DROP_MASKED: model_masked[link]++;
            DROP_TRUNCATED: model_truncated[link]++;
            default: model_prerun[link]++;
          endcase
        end
        link = pick_link(pool);
        outcome = ($urandom_range(3) == 0) ? DROP_TRUNCATED : DROP_NONE;
        valid = ($urandom_range(99) < 70);
        pa_mon_valid[port] <= valid;
        pa_mon_event[port] <= '{link: LinkW'(link), outcome: outcome};
        if (valid) begin
          if (outcome == DROP_NONE) begin
            model_placed[link]++;
          end else begin
            model_truncated[link]++;
          end
        end
      end
      for (int lane = 0; lane < NumUplinks; lane++) begin
        int unsigned link = pick_link(pool);
        int unsigned hits = $urandom_range(65535);
        bit valid = ($urandom_range(99) < 25);
        fmt_mon_trunc_valid[lane] <= valid;
        fmt_mon_trunc[lane] <= '{link: LinkW'(link), hits: 16'(hits)};
        if (valid) begin
          model_truncated[link] += hits;
          model_placed[link] -= hits;
        end
      end
      for (int link = 0; link < NumLinks; link++) begin
        bit timeout = ($urandom_range(99) < 3);
        wm_mon_timeout[link] <= timeout;
        if (timeout) begin
          model_timeouts[link]++;
        end
      end
    end
    @(posedge clk);
    quiet_sources();
    clk_cycles(6);
  endtask

  // Snapshot one link and compare every counter with the model
  task automatic check_snapshot(input int unsigned link);
    apb.write('h100, link);
    apb.expect_read('h104, 32'(model_placed[link]), $sformatf("link %0d placed", link));
    apb.expect_read('h108, 32'(model_stale[link]), $sformatf("link %0d stale", link));
    apb.expect_read('h10C, 32'(model_masked[link]), $sformatf("link %0d masked", link));
    apb.expect_read('h110, 32'(model_truncated[link]), $sformatf("link %0d truncated", link));
    apb.expect_read('h114, 32'(model_prerun[link]), $sformatf("link %0d prerun", link));
    apb.expect_read('h118, 32'(model_timeouts[link]), $sformatf("link %0d timeouts", link));
    apb.expect_read('h11C, rx_mon_counters[link].frames, $sformatf("link %0d frames", link));
    apb.expect_read('h120, rx_mon_counters[link].hits, $sformatf("link %0d hits", link));
    apb.expect_read('h124, 32'(rx_mon_counters[link].crc_errors), $sformatf("link %0d crc", link));
    apb.expect_read('h128, 32'(rx_mon_counters[link].framing_errors), $sformatf(
                    "link %0d framing", link));
    apb.expect_read('h12C, 32'(rx_mon_counters[link].lock_losses), $sformatf("link %0d lock", link
                    ));
    apb.expect_read('h130, 32'(rx_mon_counters[link].timestamp_errors), $sformatf(
                    "link %0d timestamp", link));
    apb.expect_read('h134, 32'(rx_mon_counters[link].overflows), $sformatf(
                    "link %0d overflows", link));
    apb.expect_read('h138, 32'(rx_mon_counters[link].locked), $sformatf("link %0d locked", link));
  endtask

  // Staged sets and run control

  int model_epoch = 0;
  int reasons_seen[16];
  int unsigned status_reason_seen;
  stage_t model_current;

  function automatic stage_t default_stage();
    stage_t stage;
    stage.slice_ticks = 256;
    stage.window = 8;
    stage.link_mask = 'hFF_FFFF;
    stage.mode = 0;
    stage.trigger_before = 0;
    stage.trigger_after = 0;
    stage.uplinks = 4;
    stage.policy = 0;
    stage.high = 6144;
    stage.low = 4096;
    stage.trigger_latency = 2000;
    return stage;
  endfunction

  task automatic write_stage(input stage_t stage);
    apb.write('h040, stage.slice_ticks);
    apb.write('h044, stage.window);
    apb.write('h048, stage.link_mask);
    apb.write('h04C, stage.mode);
    apb.write('h050, (stage.trigger_after << 16) | stage.trigger_before);
    apb.write('h054, stage.uplinks);
    apb.write('h058, stage.policy);
    apb.write('h05C, stage.high);
    apb.write('h060, stage.low);
    apb.write('h020, stage.trigger_latency);
  endtask

  function automatic bit set_matches(cfg_set_t set, stage_t stage);
    return set.slice_ticks == SliceTicksW'(stage.slice_ticks) &&
        set.depth == DepthW'(stage.window) && set.link_mask == NumLinks'(stage.link_mask) &&
        set.mode == mode_e'(stage.mode) && set.trigger_before == 10'(stage.trigger_before) &&
        set.trigger_after == 10'(stage.trigger_after) && set.uplinks == 3'(stage.uplinks) &&
        set.policy == policy_e'(stage.policy) && set.high == PageCountW'(stage.high) &&
        set.low == PageCountW'(stage.low);
  endfunction

  task automatic wait_commit_done(output logic [31:0] status);
    int polls = 0;
    do begin
      apb.read('h074, status);
      polls++;
      if (polls > 500) begin
        $fatal(1, "COMMIT_STATUS never showed done");
      end
    end while (status[0] || !status[1]);
  endtask

  // Check a finished START or COMMIT against the expected reason
  task automatic check_outcome(input int unsigned expected, input string what);
    logic [31:0] status;
    wait_commit_done(status);
    apb.check(status[2] == (expected == 0), $sformatf(
              "%s: accepted %0d, expected reason %0d", what, status[2], expected));
    reasons_seen[expected]++;
    status_reason_seen = status[7:4];
    apb.check(status[7:4] == 4'(expected), $sformatf(
              "%s: reason %0d, expected %0d", what, status[7:4], expected));
    apb.check(status[31:16] == 16'(model_epoch), $sformatf(
              "%s: epoch %0d, expected %0d", what, status[31:16], model_epoch));
  endtask

  task automatic stop_run();
    logic [31:0] status;
    int polls = 0;
    apb.write('h008, 32'h2);
    do begin
      apb.read('h00C, status);
      polls++;
      if (polls > 200) begin
        $fatal(1, "run never drained");
      end
    end while (!status[1]);
  endtask

  task automatic start_run(input stage_t stage, input int unsigned first_id,
                           input longint unsigned start_time);
    int unsigned expected = config_model::expected_reason(stage);
    int starts_before = start_count;
    int loads_before = load_count;
    int restarts_before = restart_count;
    write_stage(stage);
    apb.write('h010, start_time[31:0]);
    apb.write('h014, start_time[47:32]);
    apb.write('h018, first_id);
    apb.write('h008, 32'h1);
    if (expected == 0) begin
      model_epoch = 0;
      model_current = stage;
    end
    check_outcome(expected, "START");
    apb.check(start_count == starts_before + (expected == 0), "START pulse count");
    apb.check(restart_count == restarts_before + 1, "free page restarts for one START");
    apb.check(load_count == loads_before + (expected == 0), "local time load count");
    if (expected == 0) begin
      apb.check(set_matches(last_start_set, stage), "START set differs from the staged set");
      apb.check(last_run.first_slice_id == first_id, "START first slice ID");
      apb.check(last_run.start_time == start_time[47:0], "START time");
      apb.check(last_load_time == start_time[47:0], "local time load value");
    end
  endtask

  task automatic commit(input stage_t stage, input int unsigned target,
                        input int unsigned table_reason = 0);
    int unsigned validated = config_model::expected_reason(stage);
    int unsigned expected;
    int arms_before = arm_count;
    write_stage(stage);
    stub_accept = (table_reason == 0);
    stub_reason = reason_e'(table_reason);
    if (validated == 0 && config_model::target_near(
            model_current, stage, target, st_cfg_status.newest_slice_id, st_cfg_status.running
        )) begin
      validated = 11;
    end
    apb.write('h070, target);
    expected = (validated == 0) ? table_reason : validated;
    if (expected == 0) begin
      model_epoch++;
      model_current = stage;
    end
    check_outcome(expected, $sformatf("COMMIT to %0d", target));
    apb.check(arm_count == arms_before + (validated == 0), "arm request count");
    if (validated == 0) begin
      apb.check(last_arm.target == target, "arm target");
      apb.check(set_matches(last_arm.set, stage), "arm set differs from the staged set");
    end
    stub_accept = 1'b1;
  endtask

  // Draw a valid set that leaves room for every threshold check
  function automatic stage_t random_valid_stage();
    stage_t stage;
    int unsigned ticks[8] = '{16, 17, 31, 40, 79, 80, 256, 4096};
    int tries = 0;
    do begin
      stage = default_stage();
      stage.slice_ticks = ($urandom_range(1) == 0) ? ticks[$urandom_range(7)] :
          $urandom_range(16, 4096);
      stage.window = $urandom_range(1, 16);
      stage.link_mask = $urandom_range(1, 'hFF_FFFF) & 'hFF_FFFF;
      if (stage.link_mask == 0) begin
        stage.link_mask = 1;
      end
      stage.uplinks = ($urandom_range(1) == 0) ? 2 : 4;
      stage.policy = $urandom_range(1);
      stage.trigger_before = $urandom_range(1023);
      stage.trigger_after = $urandom_range(1023);
      stage.trigger_latency = $urandom_range(65535);
      tries++;
    end while (config_model::window_pages(
        stage
    ) + 17 + 1 > config_model::headroom_high(
        stage
    ) && tries < 1000);
    stage.low = $urandom_range(config_model::window_pages(stage) + 17,
                               config_model::headroom_high(stage) - 1);
    stage.high = $urandom_range(stage.low + 1, config_model::headroom_high(stage));
    return stage;
  endfunction

  // Test phases

  task automatic test_reset_values();
    reg_entry_t table_entries[$];
    logic [31:0] data;
    bit slverr;
    bit aborted;
    pick_ratio("reset values");
    register_table(table_entries);
    foreach (table_entries[index]) begin
      apb.transfer(1'b0, table_entries[index].addr, '0, '0, data, slverr, aborted);
      apb.check(!slverr, $sformatf("%s read answered PSLVERR", table_entries[index].name));
      apb.check(data == table_entries[index].reset, $sformatf(
                "%s reset value 0x%08h, expected 0x%08h",
                table_entries[index].name,
                data,
                table_entries[index].reset
                ));
    end
    $display("[%0t] reset values: %0d registers read", $realtime, table_entries.size());
  endtask

  task automatic test_access_types();
    reg_entry_t table_entries[$];
    logic [31:0] data;
    logic [31:0] previous;
    logic [31:0] written;
    logic [3:0] strb;
    logic [31:0] expected;
    pick_ratio("access types");
    register_table(table_entries);
    foreach (table_entries[index]) begin
      reg_entry_t entry = table_entries[index];
      if (entry.name == "CONTROL" || entry.name == "COMMIT" || entry.access == ACCESS_W1C ||
          entry.access == ACCESS_CLEAR) begin
        continue;
      end
      for (int trial = 0; trial < 3; trial++) begin
        apb.read(entry.addr, previous);
        written = $urandom();
        strb = (trial == 0) ? 4'hF : 4'($urandom());
        apb.write(entry.addr, written, strb);
        case (entry.access)
          ACCESS_RW: begin
            expected = previous;
            for (int lane = 0; lane < 4; lane++) begin
              if (strb[lane]) begin
                expected[lane*8+:8] = written[lane*8+:8];
              end
            end
            expected &= entry.mask;
          end
          ACCESS_WO: expected = 0;
          default:   expected = previous;
        endcase
        apb.expect_read(entry.addr, expected, $sformatf(
                        "%s after write with strobes %b", entry.name, strb));
      end
    end

    // Put the RW registers back to their reset values
    foreach (table_entries[index]) begin
      if (table_entries[index].access == ACCESS_RW) begin
        apb.write(table_entries[index].addr, table_entries[index].reset);
      end
    end
    $display("[%0t] access types checked", $realtime);
  endtask

  task automatic test_unmapped();
    int unsigned addresses[] = '{
        'h001,
        'h022,
        'h024,
        'h03C,
        'h064,
        'h06C,
        'h098,
        'h0FC,
        'h102,
        'h13C,
        'h143,
        'h194,
        'h19C,
        'h1AC,
        'h1BC,
        'h1E0,
        'h1FC,
        'h200,
        'h41C,
        'h800,
        'hFFC
    };
    logic [31:0] data;
    bit slverr;
    bit aborted;
    pick_ratio("unmapped addresses");
    foreach (addresses[index]) begin
      apb.transfer(1'b1, addresses[index], 32'hFFFF_FFFF, 4'hF, data, slverr, aborted);
      apb.check(slverr, $sformatf("write to unmapped 0x%03h without PSLVERR", addresses[index]));
      apb.transfer(1'b0, addresses[index], '0, '0, data, slverr, aborted);
      apb.check(slverr, $sformatf("read of unmapped 0x%03h without PSLVERR", addresses[index]));
      apb.check(data == 0, $sformatf("read of unmapped 0x%03h returned data", addresses[index]));
    end

    // Check that writes near a register leave it alone
    apb.expect_read('h040, 256, "STAGE_SLICE_TICKS after unmapped writes");
    apb.expect_read('h01C, 120000, "LINK_TIMEOUT after unmapped writes");
    apb.expect_read('h1A4, 0, "IRQ_ENABLE after unmapped writes");
    $display("[%0t] unmapped addresses checked", $realtime);
  endtask

  task automatic test_start_and_stop();
    stage_t stage = default_stage();
    logic [31:0] data;
    pick_ratio("start and stop");

    // Refuse a START and stay idle
    stage.window = 0;
    start_run(stage, 100, 48'h1234_5678_9ABC);
    apb.expect_read('h00C, 0, "STATUS after refused START");

    // Start with both control bits, ignoring STOP
    stage = default_stage();
    write_stage(stage);
    apb.write('h010, 32'h89AB_CDEF);
    apb.write('h014, 32'h0000_4567);
    apb.write('h018, 32'hFFFF_FFF0);
    apb.write('h008, 32'h3);
    model_epoch = 0;
    check_outcome(0, "START with STOP");
    apb.check(stop_count == 0, "STOP acted on together with START");
    apb.check(last_run.start_time == 48'h4567_89AB_CDEF, "START time");
    apb.check(last_run.first_slice_id == 32'hFFFF_FFF0, "first slice ID");
    apb.read('h00C, data);
    apb.check(data[0] == 1'b1, "STATUS.running after START");
    apb.check(data[12:8] == 5'd8, "STATUS open slices");

    // Ignore START while running
    data = restart_count;
    apb.write('h008, 32'h1);
    clk_cycles(80);
    apb.check(start_count == 1, $sformatf("START while running acted, %0d starts", start_count));
    apb.check(restart_count == data, "START while running restarted the free pages");

    // Stop, drain and raise cause 2
    stop_run();
    apb.expect_read('h00C, 32'h2, "STATUS after drain");
    apb.read('h1A0, data);
    apb.check(data[2] == 1'b1, "drained interrupt cause");
    apb.check(data[0] == 1'b1, "accepted interrupt cause");
    apb.check(data[1] == 1'b1, "refused interrupt cause");
    apb.write('h1A0, 32'h7);
    apb.expect_read('h1A0, 0, "IRQ_STATUS after clearing causes 0 to 2");

    // Ignore STOP with no run
    apb.write('h008, 32'h2);
    clk_cycles(20);
    apb.check(stop_count == 1, "STOP without a run acted");
    $display("[%0t] start and stop checked", $realtime);
  endtask

  task automatic test_validation_edges();
    int cases = 0;
    pick_ratio("validation limits");
    start_run(default_stage(), 0, 0);

    for (int round = 0; round < 12; round++) begin
      stage_t base = random_valid_stage();
      stage_t stage;
      int unsigned target = 1000 + round;

      // Window pages against LOW
      stage = base;
      stage.low = config_model::window_pages(stage) + 16;
      commit(stage, target);
      stage.low = config_model::window_pages(stage) + 17;
      commit(stage, target);

      // LOW against HIGH
      stage = base;
      stage.high = stage.low;
      commit(stage, target);
      stage.high = stage.low + 1;
      commit(stage, target);

      // HIGH against the headroom
      stage = base;
      stage.high = config_model::headroom_high(stage);
      commit(stage, target);
      stage.high = config_model::headroom_high(stage) + 1;
      commit(stage, target);
      cases += 6;
    end

    // Try each field at its range limits
    begin
      stage_t base = default_stage();
      stage_t stage;
      int unsigned ticks[4] = '{15, 16, 4096, 4097};
      int unsigned windows[4] = '{0, 1, 16, 17};
      int unsigned uplinks[6] = '{0, 1, 2, 3, 4, 5};
      base.low = 4200;
      base.high = 6000;
      base.link_mask = 'h1;
      foreach (ticks[index]) begin
        stage = base;
        stage.slice_ticks = ticks[index];
        commit(stage, 2000);
      end
      foreach (windows[index]) begin
        stage = base;
        stage.window = windows[index];
        commit(stage, 2000);
      end
      foreach (uplinks[index]) begin
        stage = base;
        stage.uplinks = uplinks[index];
        commit(stage, 2000);
      end
      stage = base;
      stage.link_mask = 0;
      commit(stage, 2000);
      stage.link_mask = 'h80_0000;
      commit(stage, 2000);
      stage = base;
      stage.high = 8192;
      commit(stage, 2000);
      stage.high = 8193;
      commit(stage, 2000);
      stage = base;
      stage.low = 0;
      commit(stage, 2000);
      stage.low = 1;
      commit(stage, 2000);
      cases += 20;
    end

    // Put the held-slice count exactly on a multiple of the slice length
    begin
      stage_t stage = default_stage();
      stage.mode = 1;
      stage.slice_ticks = 16;
      stage.window = 8;
      stage.uplinks = 4;
      stage.trigger_before = 0;
      stage.trigger_after = 0;
      stage.trigger_latency = 19 * 16 - 1;
      commit(stage, 3000);
      stage.trigger_latency = 19 * 16;
      commit(stage, 3000);
      cases += 2;
    end

    // Try slots and retained pages in triggered mode
    for (int round = 0; round < 40 && cases < 200; round++) begin
      stage_t stage = random_valid_stage();
      int unsigned limit;
      int latency;
      stage.mode = 1;
      limit = 32 - stage.window - stage.uplinks;
      latency = int'((limit - 1) * stage.slice_ticks - 1) - int'(stage.trigger_before) -
          int'(stage.trigger_after);
      if (latency < 0 || latency >= 65535) begin
        continue;
      end
      stage.trigger_latency = latency;
      commit(stage, 3000);
      stage.trigger_latency = latency + 1;
      commit(stage, 3000);
      stage.trigger_latency = latency;
      stage.low = config_model::window_pages(stage) + config_model::count_links(stage.link_mask) *
          (stage.slice_ticks / 16 + 1) * config_model::held_slices(stage) + 16;
      if (stage.low + 1 < stage.high) begin
        commit(stage, 3000);
        stage.low++;
        commit(stage, 3000);
        cases += 2;
      end
      cases += 2;
    end

    // Try random sets
    for (int round = 0; round < 60; round++) begin
      stage_t stage = random_valid_stage();
      case ($urandom_range(
          5
      ))
        0: stage.low = $urandom_range(16383);
        1: stage.high = $urandom_range(16383);
        2: stage.mode = 1;
        3: stage.window = $urandom_range(31);
        4: stage.slice_ticks = $urandom_range(8191);
        default: stage.uplinks = $urandom_range(7);
      endcase
      commit(stage, 4000 + round);
      cases++;
    end
    $display("[%0t] validation limits: %0d sets checked", $realtime, cases);
  endtask

  task automatic test_table_answers();
    stage_t stage = default_stage();
    logic [31:0] data;
    int unsigned reasons[3] = '{6, 7, 8};
    pick_ratio("slice table answers");
    foreach (reasons[index]) begin
      commit(stage, 5000, reasons[index]);
    end

    // Show an armed commit in STATUS until its target opens
    stub_open_target = 1'b0;
    commit(stage, 5100);
    apb.read('h00C, data);
    apb.check(data[3] == 1'b1, "STATUS.armed after an accepted commit");
    stub_set_epoch = model_epoch;
    clk_cycles(4);
    apb.read('h00C, data);
    apb.check(data[3] == 1'b0, "STATUS.armed after the target opened");
    stub_open_target = 1'b1;
    apb.expect_read('h078, 32'(model_epoch), "EPOCH");

    $display("[%0t] slice table answers checked", $realtime);
  endtask

  // Commit a set that adds link 3 at a given distance from the newest slice and check the
  // outcome against the expected one, not the model's
  task automatic commit_at_distance(input stage_t stage, input int unsigned distance,
                                    input int unsigned expected);
    int unsigned target = st_cfg_status.newest_slice_id + distance;
    apb.check(config_model::target_near(
              model_current, stage, target, st_cfg_status.newest_slice_id, 1'b1) == (expected == 11),
              $sformatf("model disagrees at distance %0d", distance));
    commit(stage, target, 0);
    apb.check(status_reason_seen == expected, $sformatf(
              "distance %0d with %0d-tick slices: reason %0d, expected %0d", distance,
              model_current.slice_ticks, status_reason_seen, expected));
  endtask

  // Refuse a commit that adds a link within the slot reserve of the newest open slice, worked
  // by hand from ceil(80 / L) + 1 for the slice length of the set in force
  task automatic test_target_near();
    int unsigned ticks[10] = '{16, 19, 20, 26, 27, 39, 40, 79, 80, 4096};
    int unsigned reserve[10] = '{6, 6, 5, 5, 4, 4, 3, 3, 2, 2};
    stage_t base = default_stage();
    stage_t stage;
    pick_ratio("commits near their target");
    if (st_cfg_status.running) begin
      stop_run();
    end
    base.window = 1;
    base.link_mask = 'h00_0007;
    foreach (ticks[index]) begin
      base.slice_ticks = ticks[index];
      start_run(base, 32'hFFFF_FFFE, 0);

      // Add link 3 at the limit, then one slice beyond it
      stage = base;
      stage.link_mask = 'h00_000F;
      commit_at_distance(stage, reserve[index], 11);
      commit_at_distance(stage, 1, 11);
      commit_at_distance(stage, reserve[index] + 1, 0);

      // Keep or shrink the mask at the next slice
      stage = base;
      commit_at_distance(stage, 1, 0);
      stage.link_mask = 'h00_0003;
      commit_at_distance(stage, 1, 0);
      stop_run();
    end

    // Take the reserve from the set in force, not the staged length
    base.slice_ticks = 16;
    start_run(base, 200, 0);
    stage = base;
    stage.slice_ticks = 4096;
    stage.link_mask = 'h00_000F;
    commit_at_distance(stage, 6, 11);
    commit_at_distance(stage, 7, 0);

    // Leave an opened target and a stopped run to the slice table
    stage = base;
    stage.link_mask = 'h00_00FF;
    commit(stage, st_cfg_status.newest_slice_id, 6);
    commit(stage, st_cfg_status.newest_slice_id - 1, 6);
    stop_run();
    commit(stage, st_cfg_status.newest_slice_id + 1, 8);
    start_run(default_stage(), 0, 0);

    // Require every reason code to have come up, 10 being reserved
    for (int reason = 0; reason <= 11; reason++) begin
      if (reason != 10) begin
        apb.check(reasons_seen[reason] > 0, $sformatf("reason %0d never came up", reason));
      end
    end
    $display("[%0t] commits near their target checked", $realtime);
  endtask

  task automatic test_commit_while_busy();
    stage_t stage = default_stage();
    stage_t changed;
    logic [31:0] data;
    bit slverr;
    bit aborted;
    int arms_before;
    pick_ratio("commit while validating");
    stage.window = 4;
    stage.link_mask = 'h00_F0F0;
    write_stage(stage);
    arms_before = arm_count;
    stub_delay  = 3000;
    apb.write('h070, 6000);

    // Change every staged register while the commit is busy
    changed = random_valid_stage();
    write_stage(changed);
    apb.read('h074, data);
    apb.check(data[0] == 1'b1, "COMMIT_STATUS.busy during validation");
    apb.read('h00C, data);
    apb.check(data[2] == 1'b1, "STATUS.busy during validation");
    apb.transfer(1'b1, 'h070, 6001, 4'hF, data, slverr, aborted);
    apb.check(slverr, "COMMIT while validating without PSLVERR");
    model_epoch++;
    check_outcome(0, "busy COMMIT");
    stub_delay = 2;
    apb.check(arm_count == arms_before + 1, "second COMMIT reached the slice table");
    apb.check(last_arm.target == 6000, "arm target after a refused COMMIT");
    apb.check(set_matches(last_arm.set, stage), "arm set changed by writes during validation");
    $display("[%0t] commit while validating checked", $realtime);
  endtask

  task automatic test_monitor_counters();
    int unsigned pool[$];
    pick_ratio("monitor counters");
    for (int link = 0; link < NumLinks; link++) begin
      rx_mon_counters[link] = '{
          frames: $urandom(),
          hits: $urandom(),
          crc_errors: 16'($urandom()),
          framing_errors: 16'($urandom()),
          lock_losses: 16'($urandom()),
          timestamp_errors: 16'($urandom()),
          overflows: 16'($urandom()),
          locked: 1'($urandom())
      };
    end

    // Hit one link from every source in one cycle
    @(posedge clk);
    rtr_mon_valid <= 2'b11;
    rtr_mon_event[0] <= '{link: 5'd7, outcome: DROP_TRUNCATED};
    rtr_mon_event[1] <= '{link: 5'd7, outcome: DROP_STALE};
    pa_mon_valid <= 2'b11;
    pa_mon_event[0] <= '{link: 5'd7, outcome: DROP_TRUNCATED};
    pa_mon_event[1] <= '{link: 5'd7, outcome: DROP_NONE};
    fmt_mon_trunc_valid <= '1;
    for (int lane = 0; lane < NumUplinks; lane++) begin
      fmt_mon_trunc[lane] <= '{link: 5'd7, hits: 16'hFFFF};
    end
    wm_mon_timeout <= 24'h80;
    model_truncated[7] += 2 + 4 * 65535;
    model_stale[7]++;
    model_placed[7] = model_placed[7] + 1 - 4 * 65535;
    model_timeouts[7]++;
    @(posedge clk);
    quiet_sources();
    clk_cycles(6);
    check_snapshot(7);

    // Drive random traffic on two links, then on all
    pool = '{3, 20};
    drive_events(400, pool);
    check_snapshot(3);
    check_snapshot(20);
    pool = {};
    for (int link = 0; link < NumLinks; link++) begin
      pool.push_back(link);
    end
    drive_events(400, pool);
    for (int link = 0; link < NumLinks; link += 5) begin
      check_snapshot(link);
    end

    // Read zeros for a link past the last
    apb.write('h100, 30);
    apb.expect_read('h104, 0, "snapshot of link 30");
    apb.expect_read('h100, 30, "LINK_SELECT");
    $display("[%0t] monitor counters checked", $realtime);
  endtask

  // Snapshot while every counter of the link moves each cycle
  task automatic test_snapshot_consistency();
    logic [31:0] values[14];
    bit running = 1'b1;
    pick_ratio("snapshot consistency");
    fork
      begin
        longint unsigned count = 0;
        while (running) begin
          @(posedge clk);
          count++;
          rx_mon_counters[9] <= '{
              frames: 32'(count),
              hits: 32'(3 * count),
              crc_errors: 16'(count + 1),
              framing_errors: 16'(count + 2),
              lock_losses: 16'(count + 3),
              timestamp_errors: 16'(count + 4),
              overflows: 16'(count + 5),
              locked: count[0]
          };
          rtr_mon_valid <= 2'b11;
          rtr_mon_event[0] <= '{link: 5'd9, outcome: DROP_STALE};
          rtr_mon_event[1] <= '{link: 5'd9, outcome: DROP_MASKED};
          pa_mon_valid <= 2'b01;
          pa_mon_event[0] <= '{link: 5'd9, outcome: DROP_NONE};
          model_stale[9]++;
          model_masked[9]++;
          model_placed[9]++;
          // Move a random number of hits from placed to truncated, so the counters' low bits
          // carry often while snapshots are taken
          begin
            int unsigned hits = $urandom_range(65535);
            fmt_mon_trunc_valid <= 4'b0001;
            fmt_mon_trunc[0] <= '{link: 5'd9, hits: 16'(hits)};
            model_truncated[9] += hits;
            model_placed[9] -= hits;
          end
        end
        @(posedge clk);
        quiet_sources();
      end
      begin
        logic [31:0] base[4];
        for (int round = 0; round < 8; round++) begin
          apb.write('h100, 9);
          for (int index = 0; index < 14; index++) begin
            apb.read('h104 + 4 * index, values[index]);
          end
          if (round == 0) begin
            base = '{values[0], values[1], values[2], values[3]};
          end else begin
            apb.check(
                values[1] - base[1] == (values[0] + values[3]) - (base[0] + base[3]) &&
                  values[2] - base[2] == values[1] - base[1],
                "monitor counters of one snapshot come from different cycles");
          end
          apb.check(
              values[7] == 3 * values[6] && values[8] == 16'(values[6] + 1) &&
                values[9] == 16'(values[6] + 2) && values[10] == 16'(values[6] + 3) &&
                values[11] == 16'(values[6] + 4) && values[12] == 16'(values[6] + 5) &&
                values[13] == 32'(values[6][0]),
              $sformatf("receiver counters of one snapshot disagree (frames %0d)", values[6]));
        end
        running = 1'b0;
      end
    join
    clk_cycles(6);
    check_snapshot(9);
    $display("[%0t] snapshot consistency checked", $realtime);
  endtask

  task automatic test_histogram_and_latency();
    logic [31:0] latencies[6] = '{5, 900, 32'hC000_0001, 12, 32'h8000_0000, 901};
    int unsigned peak = 0;
    pick_ratio("histogram, latency and pages");

    // Clear with the ticks stopped, then count against the model
    apb.write('h180, 1);
    for (int bin = 0; bin < 16; bin++) begin
      apb.expect_read('h140 + 4 * bin, 0, $sformatf("HIST%0d after clear", bin));
    end
    @(posedge clk);
    hist_enable = 1'b1;
    tick_enable = 1'b1;
    for (int step = 0; step < 120; step++) begin
      int unsigned used = (step % 9 == 0) ? 8192 : $urandom_range(8191);
      if ($urandom_range(3) == 0) begin
        used = (used & ~32'h1FF) | ((step % 2 == 0) ? 0 : 'h1FF);
      end
      @(posedge clk);
      bm_occupancy.used <= PageCountW'(used);
      bm_occupancy.free <= PageCountW'(8192 - used);
      peak = (used > peak) ? used : peak;
      clk_cycles($urandom_range(1, 40));
    end
    @(posedge clk);
    tick_enable = 1'b0;
    bm_occupancy.used <= 14'd100;
    bm_occupancy.free <= 14'd8092;
    clk_cycles(4);
    hist_enable = 1'b0;
    for (int bin = 0; bin < 16; bin++) begin
      apb.expect_read('h140 + 4 * bin, 32'(model_hist[bin]), $sformatf("HIST%0d", bin));
    end
    apb.write('h180, 0, 4'h2);
    apb.expect_read('h140 + 4 * 15, 0, "HIST15 after a clear with one strobe");

    // Check the peak since reset and since a clear
    apb.expect_read('h08C, 32'(peak), "PAGES_PEAK");
    apb.write('h08C, 0, 4'h1);
    apb.expect_read('h08C, 100, "PAGES_PEAK after clear");

    // Keep the largest latency until written
    foreach (latencies[index]) begin
      @(posedge clk);
      st_mon_latency_valid <= 1'b1;
      st_mon_latency_ticks <= latencies[index];
      @(posedge clk);
      st_mon_latency_valid <= 1'b0;
    end
    clk_cycles(4);
    apb.expect_read('h184, 32'hC000_0001, "WORST_LATENCY");
    apb.write('h184, 0, 4'h8);
    apb.expect_read('h184, 0, "WORST_LATENCY after clear");
    @(posedge clk);
    st_mon_latency_valid <= 1'b1;
    st_mon_latency_ticks <= 77;
    @(posedge clk);
    st_mon_latency_valid <= 1'b0;
    clk_cycles(4);
    apb.expect_read('h184, 77, "WORST_LATENCY after a new record");
    $display("[%0t] histogram, latency and pages checked", $realtime);
  endtask

  task automatic test_ecc_and_irq();
    logic [31:0] data;
    pick_ratio("ECC and interrupts");
    apb.write('h1A0, 32'h1FF);
    apb.write('h1A4, 32'h0);
    apb.expect_read('h1A0, 0, "IRQ_STATUS cleared");
    apb.check(irq == 1'b0, "irq high with no cause");

    // Count ECC events
    for (int event_index = 0; event_index < 7; event_index++) begin
      @(posedge clk);
      bm_mon_ecc <= '{
          corrected: (event_index != 3),
          uncorrectable: (event_index == 3),
          page: 13'(100 * event_index + 1)
      };
      @(posedge clk);
      bm_mon_ecc <= '0;
    end
    clk_cycles(4);
    apb.expect_read('h188, 6, "ECC_CORRECTED");
    apb.expect_read('h18C, 1, "ECC_UNCORRECTABLE");
    apb.expect_read('h190, 32'h8000_0000 | 601, "ECC_LAST_PAGE");
    apb.expect_read('h1A0, 32'h18, "IRQ_STATUS after ECC events");
    apb.expect_read('h1A8, 0, "IRQ_PENDING with nothing enabled");

    // Raise cause 5 from each kind of receiver error
    for (int kind = 0; kind < 4; kind++) begin
      @(posedge clk);
      rx_mon_events[5*kind] <= 5'(1 << (4 - kind));
      @(posedge clk);
      rx_mon_events <= '0;
      clk_cycles(4);
      apb.expect_read('h1A0, 32'h38, $sformatf("IRQ_STATUS after receiver error kind %0d", kind));
      apb.write('h1A0, 32'h20);
    end

    // Raise receiver, page and timeout causes
    @(posedge clk);
    rx_mon_events[4] <= '{
        crc_error: 1'b0,
        framing_error: 1'b0,
        lock_loss: 1'b1,
        timestamp_error: 1'b0,
        overflow: 1'b0
    };
    rx_mon_events[17] <= '{
        crc_error: 1'b0,
        framing_error: 1'b0,
        lock_loss: 1'b0,
        timestamp_error: 1'b0,
        overflow: 1'b1
    };
    @(posedge clk);
    rx_mon_events <= '0;
    clk_cycles(4);
    apb.expect_read('h1A0, 32'h78, "IRQ_STATUS after receiver events");
    @(posedge clk);
    bm_occupancy.lost <= 14'd3;
    bm_occupancy.free <= bm_occupancy.free - 14'd3;
    clk_cycles(4);
    apb.expect_read('h1A0, 32'hF8, "IRQ_STATUS after lost pages");
    @(posedge clk);
    wm_mon_timeout <= 24'h00_0002;
    model_timeouts[1]++;
    @(posedge clk);
    wm_mon_timeout <= '0;
    clk_cycles(4);
    apb.expect_read('h1A0, 32'h1F8, "IRQ_STATUS after a link timeout");

    // Enable causes and watch irq
    apb.write('h1A4, 32'hFFFF_FFFF, 4'h1);
    apb.expect_read('h1A4, 32'h0FF, "IRQ_ENABLE with one strobe");
    apb.expect_read('h1A8, 32'h0F8, "IRQ_PENDING");
    clk_cycles(8);
    apb.check(irq == 1'b1, "irq low with a pending cause");

    // Clear by writing ones, under the strobes
    apb.write('h1A0, 32'h1FF, 4'h2);
    apb.expect_read('h1A0, 32'h0F8, "IRQ_STATUS after a clear in byte 1");
    apb.write('h1A0, 32'h0F0, 4'h1);
    apb.expect_read('h1A0, 32'h008, "IRQ_STATUS after clearing bits 4 to 7");
    apb.write('h1A4, 32'h100, 4'h3);
    apb.expect_read('h1A8, 0, "IRQ_PENDING with cause 3 disabled");
    repeat (8) @(posedge pclk);
    apb.check(irq == 1'b0, "irq high with nothing pending");
    apb.write('h1A0, 32'h8);
    apb.write('h1A4, 32'h0);
    $display("[%0t] ECC and interrupts checked", $realtime);
  endtask

  // Admission, trigger and link status

  longint unsigned model_overload_entries = 0;
  longint unsigned model_hold_cycles = 0;
  longint unsigned model_slices_truncated = 0;
  longint unsigned model_forced_closes = 0;
  longint unsigned model_trig_accepted = 0;
  longint unsigned model_trig_late = 0;
  longint unsigned model_trig_overflowed = 0;
  longint unsigned model_trig_ignored = 0;
  int unsigned clear_meets_cause[11];

  // Count the cycles where a cause and its clear meet, to show that a test hit that case
  always @(posedge clk) begin
    for (int cause = 0; cause < 11; cause++) begin
      if (u_monitor.u_stats.irq_clear[cause] && u_monitor.u_stats.irq_set[cause]) begin
        clear_meets_cause[cause]++;
      end
    end
  end

  // Add one cycle of driven and injected events to the counter model
  function automatic void count_events(adm_events_t adm, trig_events_t trig);
    model_overload_entries += adm.overload_entered;
    model_hold_cycles += adm.hold_active;
    model_slices_truncated += adm.slice_truncated;
    model_forced_closes += adm.forced_close;
    model_trig_accepted += trig.accepted;
    model_trig_late += trig.late;
    model_trig_overflowed += trig.overflowed;
    model_trig_ignored += trig.ignored;
  endfunction

  task automatic check_event_counters(input string when);
    apb.expect_read('h1C0, 32'(model_overload_entries), {"OVERLOAD_ENTRIES ", when});
    apb.expect_read('h1C4, 32'(model_hold_cycles), {"HOLD_CYCLES ", when});
    apb.expect_read('h1C8, 32'(model_slices_truncated), {"SLICES_TRUNCATED ", when});
    apb.expect_read('h1CC, 32'(model_forced_closes), {"FORCED_CLOSES ", when});
    apb.expect_read('h1D0, 32'(model_trig_accepted), {"TRIG_ACCEPTED ", when});
    apb.expect_read('h1D4, 32'(model_trig_late), {"TRIG_LATE ", when});
    apb.expect_read('h1D8, 32'(model_trig_overflowed), {"TRIG_OVERFLOWED ", when});
    apb.expect_read('h1DC, 32'(model_trig_ignored), {"TRIG_IGNORED ", when});
  endtask

  // Pulse events for one cycle
  task automatic pulse_events(input adm_events_t adm, input trig_events_t trig,
                              input link_mask_t timeouts = '0);
    @(posedge clk);
    adm_events_drive <= adm;
    trig_events_drive <= trig;
    wm_mon_timeout <= timeouts;
    count_events(adm, trig);
    for (int link = 0; link < NumLinks; link++) begin
      model_timeouts[link] += timeouts[link];
    end
    @(posedge clk);
    adm_events_drive <= '0;
    trig_events_drive <= '0;
    wm_mon_timeout <= '0;
    clk_cycles(4);
  endtask

  task automatic test_link_status();
    logic [31:0] data;
    pick_ratio("dead links, hold and overload");
    for (int round = 0; round < 8; round++) begin
      link_mask_t dead = NumLinks'($urandom());
      link_mask_t hold = (round % 3 == 0) ? '0 : NumLinks'($urandom());
      bit overload = round[0];
      @(posedge clk);
      wm_cfg_dead_mask <= dead;
      adm_cfg_hold <= hold;
      adm_cfg_overload <= overload;
      clk_cycles(2);
      apb.expect_read('h090, 32'(dead), $sformatf("DEAD_LINKS, round %0d", round));
      apb.expect_read('h094, 32'(hold), $sformatf("HOLD_LINKS, round %0d", round));
      apb.read('h00C, data);
      apb.check(data[16] == overload, $sformatf("STATUS.overload, round %0d", round));
      apb.check(data[17] == (hold != '0), $sformatf("STATUS hold bit, round %0d", round));
      apb.check(data[31:18] == '0 && data[15:13] == '0, "STATUS reserved bits");
    end
    @(posedge clk);
    wm_cfg_dead_mask <= '0;
    adm_cfg_hold <= '0;
    adm_cfg_overload <= 1'b0;
    clk_cycles(2);
    apb.read('h00C, data);
    apb.check(data[17:16] == 2'b00, "STATUS overload and hold bits after the inputs fell");
    $display("[%0t] dead links, hold and overload checked", $realtime);
  endtask

  task automatic test_event_counters();
    pick_ratio("admission and trigger counters");
    check_event_counters("before any event");

    // Drive every event at random, with hold held for runs of cycles
    for (int cycle = 0; cycle < 600; cycle++) begin
      adm_events_t adm;
      trig_events_t trig;
      adm.overload_entered = ($urandom_range(99) < 10);
      adm.hold_active = (cycle % 97 < 40);
      adm.slice_truncated = ($urandom_range(99) < 20);
      adm.forced_close = ($urandom_range(99) < 5);
      trig = trig_events_t'(4'($urandom()));
      @(posedge clk);
      adm_events_drive <= adm;
      trig_events_drive <= trig;
      count_events(adm, trig);
    end
    @(posedge clk);
    adm_events_drive <= '0;
    trig_events_drive <= '0;
    clk_cycles(4);
    check_event_counters("after random events");
    $display("[%0t] admission and trigger counters checked", $realtime);
  endtask

  // Raise one cause, and check it with enable, irq and clear, then with a clear in its cycle
  task automatic check_new_cause(input int cause, input string what, input adm_events_t adm,
                                 input trig_events_t trig, input link_mask_t timeouts);
    int unsigned meets_before = clear_meets_cause[cause];
    logic [31:0] bit_value = 32'h1 << cause;

    pulse_events(adm, trig, timeouts);
    apb.expect_read('h1A0, bit_value, $sformatf("IRQ_STATUS after %s", what));
    apb.expect_read('h1A8, 0, $sformatf("IRQ_PENDING after %s with nothing enabled", what));
    apb.check(irq == 1'b0, $sformatf("irq after %s with nothing enabled", what));

    // Enable it
    apb.write('h1A4, bit_value);
    apb.expect_read('h1A8, bit_value, $sformatf("IRQ_PENDING after %s", what));
    repeat (8) @(posedge pclk);
    apb.check(irq == 1'b1, $sformatf("irq low after %s", what));

    // Clear it while the source raises it again in the clear's cycle
    adm_events_inject = adm;
    trig_events_inject = trig;
    timeout_inject = timeouts;
    inject_armed = 1'b1;
    apb.write('h1A0, bit_value);
    inject_armed = 1'b0;
    count_events(adm, trig);
    for (int link = 0; link < NumLinks; link++) begin
      model_timeouts[link] += timeouts[link];
    end
    apb.check(clear_meets_cause[cause] == meets_before + 1, $sformatf(
              "%s: the clear met the cause in %0d cycles, expected one", what,
              clear_meets_cause[cause] - meets_before));
    apb.expect_read('h1A0, bit_value, $sformatf("IRQ_STATUS after %s raised in its clear", what));

    // Clear it for good
    apb.write('h1A0, bit_value);
    apb.expect_read('h1A0, 0, $sformatf("IRQ_STATUS after clearing %s", what));
    apb.expect_read('h1A8, 0, $sformatf("IRQ_PENDING after clearing %s", what));
    repeat (8) @(posedge pclk);
    apb.check(irq == 1'b0, $sformatf("irq high after clearing %s", what));
    apb.write('h1A4, 0);
  endtask

  task automatic test_new_causes();
    adm_events_t adm;
    trig_events_t trig;
    pick_ratio("link timeout, overload and trigger causes");
    apb.write('h1A0, 32'h7FF);
    apb.write('h1A4, 0);
    apb.expect_read('h1A0, 0, "IRQ_STATUS cleared");

    // Raise no cause from the other events
    adm = '{overload_entered: 1'b0, hold_active: 1'b1, slice_truncated: 1'b1, forced_close: 1'b1};
    trig = '{accepted: 1'b1, late: 1'b0, overflowed: 1'b0, ignored: 1'b1};
    pulse_events(adm, trig);
    apb.expect_read('h1A0, 0, "IRQ_STATUS after events that raise no cause");

    check_new_cause(8, "a link timeout", '0, '0, 24'h00_0800);
    adm = '0;
    adm.overload_entered = 1'b1;
    check_new_cause(9, "overload entered", adm, '0, '0);
    trig = '0;
    trig.late = 1'b1;
    check_new_cause(10, "a late trigger", '0, trig, '0);
    trig = '0;
    trig.overflowed = 1'b1;
    check_new_cause(10, "a trigger overflow", '0, trig, '0);

    // Keep the enable of the new causes under the byte strobes
    apb.write('h1A4, 32'hFFFF_FFFF, 4'h2);
    apb.expect_read('h1A4, 32'h700, "IRQ_ENABLE written in byte 1");
    apb.write('h1A4, 0);
    check_event_counters("after the cause checks");
    check_snapshot(11);
    $display("[%0t] link timeout, overload and trigger causes checked", $realtime);
  endtask

  task automatic test_trigger_latency_refusal();
    logic [31:0] data;
    bit slverr;
    bit aborted;
    logic [3:0] strobes[3] = '{4'hF, 4'h2, 4'h0};
    pick_ratio("TRIGGER_LATENCY while triggered slices depend on it");
    apb.write('h020, 1234);
    apb.expect_read('h020, 1234, "TRIGGER_LATENCY written while free");

    @(posedge clk);
    st_cfg_trig_busy <= 1'b1;
    clk_cycles(2);
    foreach (strobes[index]) begin
      apb.transfer(1'b1, 'h020, 32'h0000_0777, strobes[index], data, slverr, aborted);
      apb.check(slverr, $sformatf("TRIGGER_LATENCY write with strobes %b while busy without PSLVERR",
                                  strobes[index]));
    end
    apb.transfer(1'b0, 'h020, '0, '0, data, slverr, aborted);
    apb.check(!slverr, "TRIGGER_LATENCY read while busy answered PSLVERR");
    apb.check(data == 1234, $sformatf("TRIGGER_LATENCY 0x%0h after refused writes", data));
    apb.check(cfg_trig_latency == 1234, "latency output changed by a refused write");
    apb.transfer(1'b1, 'h044, 32'd5, 4'hF, data, slverr, aborted);
    apb.check(!slverr, "STAGE_WINDOW write while the latency is locked answered PSLVERR");
    apb.expect_read('h044, 5, "STAGE_WINDOW written while the latency is locked");

    @(posedge clk);
    st_cfg_trig_busy <= 1'b0;
    clk_cycles(2);
    apb.transfer(1'b1, 'h020, 32'h0000_0777, 4'hF, data, slverr, aborted);
    apb.check(!slverr, "TRIGGER_LATENCY write after the lock fell answered PSLVERR");
    apb.expect_read('h020, 32'h777, "TRIGGER_LATENCY after the lock fell");
    apb.write('h020, 2000);
    apb.write('h044, 8);
    $display("[%0t] TRIGGER_LATENCY refusal checked", $realtime);
  endtask

  // Retained pages at its limit, worked by hand: 256-tick slices, window 2, four links, four
  // uplinks, before 16, after 48 and latency 2,000 hold floor(2064 / 256) + 2 = 10 slices, so
  // 2 * 4 * 17 + 4 * 17 * 10 + 16 = 832 pages must stay below LOW.
  task automatic test_retained_pages();
    stage_t stage = default_stage();
    pick_ratio("retained pages");
    stage.mode = 1;
    stage.slice_ticks = 256;
    stage.window = 2;
    stage.link_mask = 'h00_000F;
    stage.uplinks = 4;
    stage.trigger_before = 16;
    stage.trigger_after = 48;
    stage.trigger_latency = 2000;
    stage.high = 6144;

    // Refuse and accept a triggered START at the limit
    stage.low = 832;
    apb.check(config_model::expected_reason(stage) == 9, "model: LOW 832 is not refused");
    start_run(stage, 0, 0);
    stage.low = 833;
    apb.check(config_model::expected_reason(stage) == 0, "model: LOW 833 is refused");
    start_run(stage, 0, 0);
    stop_run();

    // Refuse a COMMIT ahead of the slice table's own refusal
    start_run(default_stage(), 0, 0);
    stage.low = 832;
    commit(stage, 500, 6);
    stage.low = 833;
    commit(stage, 501);
    stage.low = 832;
    stage.trigger_latency = 1791;
    commit(stage, 502);
    stop_run();
    $display("[%0t] retained pages checked", $realtime);
  endtask

  // Cut a COMMIT off with a pclk reset at several points
  task automatic test_apb_reset();
    logic [31:0] data;
    bit slverr;
    bit aborted;
    stage_t stage = default_stage();
    pick_ratio("APB reset in mid-access");
    write_stage(stage);
    for (int round = 0; round < 8; round++) begin
      int arms_before = arm_count;
      int cut = round;
      pick_ratio($sformatf("APB reset, round %0d", round));
      fork
        apb.transfer(1'b1, 'h070, 7000 + round, 4'hF, data, slverr, aborted);
        begin
          repeat (2 + cut) @(posedge pclk);
          #(pclk_half / 3);
          presetn_pin = 1'b0;
          apb.abort   = 1'b1;
        end
      join
      apb.check(aborted || !slverr, "COMMIT cut by APB reset ended with PSLVERR");
      repeat ($urandom_range(1, 3)) @(posedge pclk);
      presetn_pin = 1'b1;
      apb.abort   = 1'b0;

      // Access in the first cycle after the reset ends
      apb.expect_read('h000, 32'h4257_5453, "ID right after APB reset");
      clk_cycles(150);
      wait_commit_done(data);
      apb.check(arm_count - arms_before <= 1, $sformatf(
                "COMMIT cut by APB reset executed %0d times", arm_count - arms_before));
      if (arm_count != arms_before) begin
        model_epoch++;
      end
      apb.check(data[31:16] == 16'(model_epoch), "epoch after a COMMIT cut by APB reset");
    end

    // Reset just after a response, while the core still holds its acknowledge
    apb.write('h044, 5);
    for (int round = 0; round < 8; round++) begin
      pick_ratio($sformatf("APB reset after a response, round %0d", round));

      // Run pclk far faster than clk in some rounds, where the core can miss a short gap
      if (round >= 4) begin
        pclk_half = 0.1;
        repeat (4) @(posedge pclk);
      end
      apb.expect_read('h000, 32'h4257_5453, "ID before APB reset");
      #(pclk_half / 2);
      presetn_pin = 1'b0;
      repeat (round % 2) @(posedge pclk);
      #(pclk_half / 2);
      presetn_pin = 1'b1;
      apb.expect_read('h044, 5, "STAGE_WINDOW right after APB reset");
    end
    apb.write('h044, 8);
    $display("[%0t] APB reset in mid-access checked", $realtime);
  endtask

  // Reset the core under an access, during accesses and right after
  task automatic test_core_reset();
    logic [31:0] data;
    bit slverr;
    bit aborted;
    pick_ratio("core reset in mid-access");
    apb.write('h044, 3);
    for (int round = 0; round < 6; round++) begin
      pick_ratio($sformatf("core reset, round %0d", round));
      fork
        apb.transfer(1'b0, 'h044, '0, '0, data, slverr, aborted);
        begin
          @(posedge pclk);
          @(posedge pclk);
          #(pclk_half / 2);
          rst_n_pin = 1'b0;
        end
      join
      apb.check(slverr && !aborted, "access cut by a core reset without PSLVERR");
      apb.check(data == 0, "access cut by a core reset returned data");

      // Access while the core is in reset
      apb.transfer(1'b1, 'h044, 5, 4'hF, data, slverr, aborted);
      apb.check(slverr, "write during core reset without PSLVERR");
      apb.transfer(1'b0, 'h000, '0, '0, data, slverr, aborted);
      apb.check(slverr, "read during core reset without PSLVERR");

      // Access in the first cycle after release
      @(posedge pclk);
      rst_n_pin = 1'b1;
      apb.expect_read('h044, 8, "STAGE_WINDOW in the first cycle after core reset");
      apb.write('h044, 3);
      apb.expect_read('h044, 3, "STAGE_WINDOW written once after core reset");
    end
    model_epoch = 0;
    apb.expect_read('h074, 0, "COMMIT_STATUS after core reset");
    $display("[%0t] core reset in mid-access checked", $realtime);
  endtask

  // Drop rst_n at points between the read's acknowledge reaching pclk and the
  // pclk edge that captures its answer
  task automatic test_core_reset_at_capture();
    logic [31:0] data;
    bit slverr;
    bit aborted;
    int normal = 0;
    int refused = 0;
    for (int round = 0; round < 24; round++) begin
      logic [31:0] value = 32'(2 + round % 6);
      realtime lead;
      pick_ratio($sformatf("core reset at the answer's capture, round %0d", round));
      apb.write('h044, value);
      lead = 2 * pclk_half * (round % 4 == 0 ? 0.02 : (round % 4) / 4.0);
      fork
        apb.transfer(1'b0, 'h044, '0, '0, data, slverr, aborted);
        begin
          @(posedge u_apb_bridge.apb_ack);
          #(2 * pclk_half - lead);
          rst_n_pin = 1'b0;
        end
      join

      // Accept a whole answer of either kind
      if (slverr) begin
        refused++;
        apb.check(data == 0, $sformatf("PSLVERR at the capture came with PRDATA 0x%08h", data));
      end else begin
        normal++;
        apb.check(data == value, $sformatf(
                  "normal answer at the capture read 0x%08h, expected 0x%08h", data, value));
      end
      $display("[%0t] rst_n fell %.3f ns before the capture: PSLVERR %0d, PRDATA 0x%08h",
               $realtime, lead, slverr, data);

      // Release and check that the core is back
      clk_cycles(4);
      rst_n_pin = 1'b1;
      clk_cycles(8);
      repeat (8) @(posedge pclk);
      apb.expect_read('h044, 8, "STAGE_WINDOW after a reset at the capture");
    end
    $display("[%0t] core reset at the capture checked: %0d normal answers, %0d PSLVERR",
             $realtime, normal, refused);
  endtask

  // Run every phase

  initial begin
    string test_name;
    apb = new(apb_bus);
    clear_model();
    $display("[%0t] tb_config starts", $realtime);

    // Assert both resets with an edge, so that a random start state is cleared
    #0.1;
    rst_n_pin   = 1'b0;
    presetn_pin = 1'b0;
    #20;
    rst_n_pin   = 1'b1;
    presetn_pin = 1'b1;
    repeat (6) @(posedge pclk);

    test_reset_values();
    test_access_types();
    test_unmapped();
    test_start_and_stop();
    test_retained_pages();
    test_trigger_latency_refusal();
    test_validation_edges();
    test_table_answers();
    test_target_near();
    test_commit_while_busy();
    test_monitor_counters();
    test_snapshot_consistency();
    test_histogram_and_latency();
    test_ecc_and_irq();
    test_link_status();
    test_event_counters();
    test_new_causes();
    test_apb_reset();
    test_core_reset();
    test_core_reset_at_capture();

    if (!$value$plusargs("TEST_NAME=%s", test_name)) begin
      test_name = "tb_config";
    end
    $display("[%0t] %0d checks, %0d errors", $realtime, apb.checks, apb.errors);
    if (apb.errors == 0 && apb.checks > 0 && bw_sva_pkg::failures == 0) begin
      $display("TEST PASSED: %s", test_name);
    end else begin
      $fatal(1, "%s failed with %0d errors", test_name, apb.errors);
    end
    $finish;
  end

endmodule
