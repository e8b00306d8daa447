// Testbench cover points

package bw_cover_pkg;
  import bw_pkg::*;
  import bw_tb_pkg::*;

  // Hit outcomes, as the per-link counters name them
  typedef enum int {
    OUTCOME_PLACED,
    OUTCOME_STALE,
    OUTCOME_MASKED,
    OUTCOME_TRUNCATED,
    OUTCOME_PRERUN
  } bw_cover_outcome_e;

  // Staged registers whose change a commit can carry
  typedef enum int {
    FIELD_SLICE_TICKS,
    FIELD_WINDOW,
    FIELD_LINK_MASK,
    FIELD_MODE,
    FIELD_BEFORE,
    FIELD_AFTER,
    FIELD_UPLINKS,
    FIELD_POLICY,
    FIELD_HIGH,
    FIELD_LOW
  } bw_cover_field_e;

  // Reset cases seen on the ports
  typedef enum int {
    RESET_CORE_MID_RUN,
    RESET_CORE_MID_RECORD,
    RESET_CORE_TRIGGERS_PENDING,
    RESET_CORE_ACCESS_REFUSED,
    RESET_CORE_ACCESS_HELD,
    RESET_CORE_FIRST_CYCLE,
    RESET_APB_MID_RUN,
    RESET_APB_ACCESS_CUT,
    RESET_APB_FIRST_CYCLE
  } bw_cover_reset_e;

  // What an early record met after its first beat
  typedef enum int {
    EARLY_WATERMARK,
    EARLY_DEPTH,
    EARLY_FORCED,
    EARLY_STOP,
    EARLY_TRUNCATION
  } bw_cover_early_e;

  localparam int unsigned ScanCycles = 64;
  localparam int unsigned NearCloseCycles = 64;

  class bw_cover extends bw_env_hook;
    bw_env env;

    // Staged registers as last written over APB, and the set last accepted
    protected bit [31:0] staged[bit [11:0]];
    protected bit [31:0] pending_set[bit [11:0]];
    protected bit [31:0] accepted_set[bit [11:0]];
    protected bit pending_commit;
    protected bit pending_start;
    protected bit [15:0] last_epoch;

    // Port state of the previous cycle
    protected bit [3:0] in_record;
    protected bit [3:0] xoff_before;
    protected bit [23:0] hold_before;
    protected bit rst_n_before;
    protected bit presetn_before;
    protected bit core_ready_pclk_before;
    protected bit status_known;
    protected bit overload_before;

    // Core reset release, edges counted as the environment counts them
    protected bit core_released;
    protected realtime core_release_time;

    // APB access in progress
    protected bit access_open;
    protected bit access_in_core_reset;
    protected bit access_first_cycle_core;
    protected bit access_first_cycle_apb;

    // Model state of the previous cycle
    protected bw_run_info run_before;
    protected bit [23:0] dead_before;
    protected int oldest_before;
    protected longint unsigned last_close_cycle;
    protected longint unsigned last_hold_rise;
    protected bit close_seen;
    protected bit hold_rise_seen;

    // Hits waiting for their slice's record, by slice
    protected int hit_cursor;
    protected bw_run_info bucket_run;
    protected int waiting[int][$];

    // Triggers already looked at
    protected int trigger_cursor;
    protected bw_trigger first_trigger;

    // Slice records taken this cycle, judged once the scoreboard has seen them
    protected bw_run_info record_runs[$];
    protected int record_slices[$];
    protected bit [7:0] record_header_flags[$];
    protected bit [7:0] record_flags[$];

    covergroup cg_close with function sample (int reason);
      option.per_instance = 0;
      cp_reason: coverpoint reason {
        bins watermark = {CLOSE_WATERMARK};
        bins depth = {CLOSE_DEPTH};
        bins forced = {CLOSE_FORCED};
        bins run_stop = {CLOSE_STOP};
      }
    endgroup

    covergroup cg_early with function sample (int meeting);
      option.per_instance = 0;
      cp_meeting: coverpoint meeting {
        bins watermark = {EARLY_WATERMARK};
        bins depth = {EARLY_DEPTH};
        bins forced = {EARLY_FORCED};
        bins run_stop = {EARLY_STOP};
        bins truncation = {EARLY_TRUNCATION};
      }
    endgroup

    covergroup cg_outcome with function sample (int outcome, bit policy);
      option.per_instance = 0;
      cp_outcome: coverpoint outcome {
        bins placed = {OUTCOME_PLACED};
        bins stale = {OUTCOME_STALE};
        bins masked = {OUTCOME_MASKED};
        bins truncated = {OUTCOME_TRUNCATED};
        bins prerun = {OUTCOME_PRERUN};
      }
      cp_policy: coverpoint policy {bins hold = {1'b0}; bins truncate = {1'b1};}
      cx_outcome_policy: cross cp_outcome, cp_policy;
    endgroup

    covergroup cg_overload with function sample (bit entry, bit policy);
      option.per_instance = 0;
      cp_change: coverpoint entry {bins exit = {1'b0}; bins entry = {1'b1};}
      cp_policy: coverpoint policy {bins hold = {1'b0}; bins truncate = {1'b1};}
      cx_change_policy: cross cp_change, cp_policy;
    endgroup

    // A value of zero stands for no refusal of that kind
    covergroup cg_refusal with function sample (int commit_code, int start_code);
      option.per_instance = 0;
      cp_commit: coverpoint commit_code {
        bins range = {1};
        bins window_pages = {2};
        bins low_high = {3};
        bins headroom = {4};
        bins slots = {5};
        bins target_opened = {6};
        bins armed = {7};
        bins not_running = {8};
        bins retained_pages = {9};
      }
      cp_start: coverpoint start_code {
        bins range = {1};
        bins window_pages = {2};
        bins low_high = {3};
        bins headroom = {4};
        bins slots = {5};
        bins retained_pages = {9};
      }
    endgroup

    covergroup cg_commit_field with function sample (int field);
      option.per_instance = 0;
      cp_field: coverpoint field {
        bins slice_ticks = {FIELD_SLICE_TICKS};
        bins window = {FIELD_WINDOW};
        bins link_mask = {FIELD_LINK_MASK};
        bins mode = {FIELD_MODE};
        bins trigger_before = {FIELD_BEFORE};
        bins trigger_after = {FIELD_AFTER};
        bins uplinks = {FIELD_UPLINKS};
        bins policy = {FIELD_POLICY};
        bins high = {FIELD_HIGH};
        bins low = {FIELD_LOW};
      }
    endgroup

    // A value of -1 stands for no flag of that record type
    covergroup cg_flag with function sample (int slice_flag, int event_flag);
      option.per_instance = 0;
      cp_slice: coverpoint slice_flag {
        bins truncated = {0};
        bins depth = {1};
        bins forced = {2};
        bins run_stop = {3};
        bins corrected = {6};
        bins uncorrectable = {7};
      }
      cp_event: coverpoint event_flag {
        bins truncated = {0};
        bins depth = {1};
        bins forced = {2};
        bins run_stop = {3};
        bins clipped = {4};
        bins overflow = {5};
        bins corrected = {6};
        bins uncorrectable = {7};
      }
    endgroup

    covergroup cg_xoff with function sample (int uplink);
      option.per_instance = 0;
      cp_uplink: coverpoint uplink {
        bins uplink0 = {0}; bins uplink1 = {1}; bins uplink2 = {2}; bins uplink3 = {3};
      }
    endgroup

    covergroup cg_link with function sample (bit readmission);
      option.per_instance = 0;
      cp_change: coverpoint readmission {bins timeout = {1'b0}; bins readmission = {1'b1};}
    endgroup

    covergroup cg_fill with function sample (bit hold_first);
      option.per_instance = 0;
      cp_order: coverpoint hold_first {
        bins close_then_hold = {1'b0}; bins hold_then_close = {1'b1};
      }
    endgroup

    covergroup cg_window with function sample (int span);
      option.per_instance = 0;
      cp_span: coverpoint span {
        bins one_slice = {0}; bins slice_boundary = {1}; bins epoch_boundary = {2};
      }
    endgroup

    covergroup cg_trigger_queue with function sample (int position);
      option.per_instance = 0;
      cp_position: coverpoint position {bins pending_64 = {64}; bins dropped_65 = {65};}
    endgroup

    covergroup cg_reset with function sample (int kind);
      option.per_instance = 0;
      cp_kind: coverpoint kind {
        bins core_mid_run = {RESET_CORE_MID_RUN};
        bins core_mid_record = {RESET_CORE_MID_RECORD};
        bins core_triggers_pending = {RESET_CORE_TRIGGERS_PENDING};
        bins core_access_refused = {RESET_CORE_ACCESS_REFUSED};
        bins core_access_held = {RESET_CORE_ACCESS_HELD};
        bins core_first_cycle = {RESET_CORE_FIRST_CYCLE};
        bins apb_mid_run = {RESET_APB_MID_RUN};
        bins apb_access_cut = {RESET_APB_ACCESS_CUT};
        bins apb_first_cycle = {RESET_APB_FIRST_CYCLE};
      }
    endgroup

    function new();
      cg_close = new();
      cg_early = new();
      cg_outcome = new();
      cg_overload = new();
      cg_refusal = new();
      cg_commit_field = new();
      cg_flag = new();
      cg_xoff = new();
      cg_link = new();
      cg_fill = new();
      cg_window = new();
      cg_trigger_queue = new();
      cg_reset = new();
      reset_staged();
      rst_n_before = 1;
      presetn_before = 1;
      core_ready_pclk_before = 1;
      core_released = 1;
      core_release_time = 0;
    endfunction

    // Join the environment and watch its APB port
    task attach(bw_env env);
      this.env = env;
      env.add_hook(this);
      fork
        apb_loop();
      join_none
    endtask

    // Take the reset values of the staged registers
    protected function void reset_staged();
      staged.delete();
      staged[RegStageSliceTicks] = 256;
      staged[RegStageWindow] = 8;
      staged[RegStageLinkMask] = 32'h00FF_FFFF;
      staged[RegStageMode] = 0;
      staged[RegStageTrigger] = 0;
      staged[RegStageUplinks] = 4;
      staged[RegStagePolicy] = 0;
      staged[RegStageHigh] = 6144;
      staged[RegStageLow] = 4096;
      accepted_set = staged;
      pending_commit = 0;
      pending_start = 0;
      last_epoch = 0;
      status_known = 0;
    endfunction

    // Policy of the newest slice the model has opened
    protected function bit newest_policy();
      bw_run_info run;
      tb_param_set_t set;
      run = env.model.run;
      if (run == null) return staged[RegStagePolicy][0];
      set = set_in(run, run.newest < 0 ? 0 : run.newest);
      return set.policy;
    endfunction

    protected static function tb_param_set_t set_in(bw_run_info run, int k);
      int epoch;
      epoch = 0;
      foreach (run.first_index[e]) if (k >= run.first_index[e]) epoch = e;
      return run.sets[epoch];
    endfunction

    protected function bit run_running();
      return env.model.run != null && !env.model.run.stopped;
    endfunction

    // Sample APB transfers and the two resets at every pclk edge
    protected task apb_loop();
      forever begin
        @(posedge env.apb.pclk);
        apb_edge();
      end
    endtask

    protected function void apb_edge();
      bit presetn;
      bit rst_n;
      bit core_ready;
      presetn = env.apb.presetn;
      rst_n = env.ctl.rst_n;

      // Compare times, because a pclk edge may fall on clk edge 4 in either order
      core_ready = rst_n && core_released && $realtime > core_release_time;

      // Note an APB reset in mid-run and an access it cuts off
      if (!presetn && presetn_before) begin
        if (run_running()) cg_reset.sample(RESET_APB_MID_RUN);
        if (access_open || env.apb.psel) cg_reset.sample(RESET_APB_ACCESS_CUT);
        access_open = 0;
      end

      // Note where each access starts
      if (presetn && env.apb.psel && !env.apb.penable && !access_open) begin
        access_open = 1;
        access_in_core_reset = !core_ready;
        access_first_cycle_core = core_ready && !core_ready_pclk_before;
        access_first_cycle_apb = !presetn_before;
      end

      // Take each completed access
      if (presetn && access_open && env.apb.psel && env.apb.penable && env.apb.pready) begin
        access_open = 0;
        if (access_in_core_reset)
          cg_reset.sample(env.apb.pslverr ? RESET_CORE_ACCESS_REFUSED : RESET_CORE_ACCESS_HELD);
        if (access_first_cycle_core && !env.apb.pslverr) cg_reset.sample(RESET_CORE_FIRST_CYCLE);
        if (access_first_cycle_apb && !env.apb.pslverr && core_ready)
          cg_reset.sample(RESET_APB_FIRST_CYCLE);
        apb_access(env.apb.pwrite, env.apb.paddr, env.apb.pwdata, env.apb.pstrb, env.apb.prdata,
                   env.apb.pslverr);
      end
      presetn_before = presetn;
      core_ready_pclk_before = core_ready;
    endfunction

    // Follow staged writes, commits, starts and the status registers
    protected function void apb_access(bit write, bit [11:0] address, bit [31:0] wdata,
                                       bit [3:0] strobe, bit [31:0] rdata, bit error);
      if (error) return;
      if (write && staged.exists(address)) begin
        for (int b = 0; b < 4; b++) if (strobe[b]) staged[address][8*b+:8] = wdata[8*b+:8];
      end else if (write && address == RegCommit) begin
        pending_set = staged;
        pending_commit = 1;
        pending_start = 0;
      end else if (write && address == RegControl && wdata[0] && strobe != 0) begin
        if (env.model.run == null || env.model.run.drained) begin
          pending_set = staged;
          pending_start = 1;
          pending_commit = 0;
        end
      end else if (!write && address == RegCommitStatus && rdata[1]) begin
        commit_outcome(rdata[2], int'(rdata[7:4]), rdata[31:16]);
      end else if (!write && address == RegStatus) begin
        if (status_known && rdata[16] != overload_before && env.model.run != null)
          cg_overload.sample(rdata[16], newest_policy());
        overload_before = rdata[16];
        status_known = 1;
      end
    endfunction

    // Take the outcome of the START or COMMIT last written
    protected function void commit_outcome(bit accepted, int reason, bit [15:0] epoch);
      if (pending_start) begin
        if (!accepted) cg_refusal.sample(0, reason);
        else begin
          accepted_set = pending_set;
          last_epoch   = epoch;
        end
        pending_start = 0;
      end else if (pending_commit && (!accepted || epoch != last_epoch)) begin
        if (!accepted) cg_refusal.sample(reason, 0);
        else begin
          sample_fields();
          accepted_set = pending_set;
          last_epoch   = epoch;
        end
        pending_commit = 0;
      end
    endfunction

    protected function void sample_fields();
      if (pending_set[RegStageSliceTicks][12:0] != accepted_set[RegStageSliceTicks][12:0])
        cg_commit_field.sample(FIELD_SLICE_TICKS);
      if (pending_set[RegStageWindow][4:0] != accepted_set[RegStageWindow][4:0])
        cg_commit_field.sample(FIELD_WINDOW);
      if (pending_set[RegStageLinkMask][23:0] != accepted_set[RegStageLinkMask][23:0])
        cg_commit_field.sample(FIELD_LINK_MASK);
      if (pending_set[RegStageMode][0] != accepted_set[RegStageMode][0])
        cg_commit_field.sample(FIELD_MODE);
      if (pending_set[RegStageTrigger][9:0] != accepted_set[RegStageTrigger][9:0])
        cg_commit_field.sample(FIELD_BEFORE);
      if (pending_set[RegStageTrigger][25:16] != accepted_set[RegStageTrigger][25:16])
        cg_commit_field.sample(FIELD_AFTER);
      if (pending_set[RegStageUplinks][2:0] != accepted_set[RegStageUplinks][2:0])
        cg_commit_field.sample(FIELD_UPLINKS);
      if (pending_set[RegStagePolicy][0] != accepted_set[RegStagePolicy][0])
        cg_commit_field.sample(FIELD_POLICY);
      if (pending_set[RegStageHigh][13:0] != accepted_set[RegStageHigh][13:0])
        cg_commit_field.sample(FIELD_HIGH);
      if (pending_set[RegStageLow][13:0] != accepted_set[RegStageLow][13:0])
        cg_commit_field.sample(FIELD_LOW);
    endfunction

    // Watch the core-side ports and the model every cycle
    virtual function void cycle(bw_env env);
      bit rst_n;
      rst_n = env.ctl.rst_n;
      sample_early_records();

      // Mark the core out of reset after edge 4 of a release
      if (env.release_edge == 0) core_released = 0;
      else if (env.release_edge >= 4 && !core_released) begin
        core_released = 1;
        core_release_time = $realtime;
      end

      // Note a core reset in mid-run, in mid-record or with triggers pending
      if (!rst_n && rst_n_before) begin
        if (run_running()) cg_reset.sample(RESET_CORE_MID_RUN);
        if ((in_record | env.up.tvalid) != 0) cg_reset.sample(RESET_CORE_MID_RECORD);
        if (triggers_pending()) cg_reset.sample(RESET_CORE_TRIGGERS_PENDING);
        reset_staged();
      end
      rst_n_before = rst_n;
      if (!rst_n) begin
        in_record   = 0;
        xoff_before = env.up.xoff;
        hold_before = 0;
        return;
      end

      sample_uplinks();
      sample_links();
      if (env.clock.cycle % ScanCycles == 0) begin
        scan_hits();
        scan_triggers();
      end
    endfunction

    // XOFF raised on an uplink in the middle of a record
    protected function void sample_uplinks();
      for (int u = 0; u < 4; u++) begin
        if (env.up.xoff[u] && !xoff_before[u] && in_record[u]) cg_xoff.sample(u);
        if (env.up.tvalid[u] && env.up.tready[u]) in_record[u] = !env.up.tlast[u];
      end
      xoff_before = env.up.xoff;
    endfunction

    // Timeouts, readmissions, closes and hold, from the model and the pins
    protected function void sample_links();
      bw_run_info run;
      bit [23:0] hold;
      run  = env.model.run;
      hold = env.phy.hold;
      if (run != run_before) begin
        dead_before = 0;
        oldest_before = 0;
        close_seen = 0;
        hold_rise_seen = 0;
        run_before = run;
      end
      if (run == null) return;
      if ((run.dead & ~dead_before) != 0) cg_link.sample(1'b0);
      if ((dead_before & ~run.dead) != 0) cg_link.sample(1'b1);
      dead_before = run.dead;

      // Buffer reaching HIGH near a close: hold rises on the pins under HOLD
      if (run.oldest != oldest_before) begin
        last_close_cycle = env.clock.cycle;
        close_seen = 1;
        if (hold_rise_seen && env.clock.cycle <= last_hold_rise + NearCloseCycles)
          cg_fill.sample(1'b1);
        oldest_before = run.oldest;
      end
      if (hold != 0 && hold_before == 0 && env.clock.cycle > env.reset_release_cycle + 20) begin
        last_hold_rise = env.clock.cycle;
        hold_rise_seen = 1;
        if (close_seen && env.clock.cycle <= last_close_cycle + NearCloseCycles)
          cg_fill.sample(1'b0);
      end
      hold_before = hold;
    endfunction

    // Give every hit of a streaming slice its outcome once the slice's record is in
    protected function void scan_hits();
      bw_ref_model model;
      model = env.model;
      if (model.run != bucket_run) begin
        decide_waiting(1);
        waiting.delete();
        bucket_run = model.run;
      end
      while (hit_cursor < model.hits.size()) begin
        tb_hit_t hit;
        hit = model.hits[hit_cursor];
        if (hit.generation == model.generation) begin
          if (hit.slice_index == -1 || (model.run != null && hit.tick_time < model.run.start_time))
            cg_outcome.sample(OUTCOME_PRERUN, prerun_policy());
          else if (hit.slice_index == -2) cg_outcome.sample(OUTCOME_STALE, newest_policy());
          else if (model.run != null) waiting[hit.slice_index].push_back(hit_cursor);
        end
        hit_cursor++;
      end
      decide_waiting(0);
    endfunction

    // A pre-run hit counts under the first set of the run, or the staged set
    protected function bit prerun_policy();
      if (env.model.run == null) return staged[RegStagePolicy][0];
      return env.model.run.sets[0].policy;
    endfunction

    protected function void decide_waiting(bit final_pass);
      bw_run_info run;
      int done[$];
      run = bucket_run;
      if (run == null) return;
      foreach (waiting[k]) begin
        tb_param_set_t set;
        set = set_in(run, k);
        if (set.mode == 1'b1) done.push_back(k);
        else if (run.seen.exists(k)) begin
          for (int i = 0; i < waiting[k].size(); i++) sample_hit(run, k, set, waiting[k][i]);
          done.push_back(k);
        end
      end
      foreach (done[i]) waiting.delete(done[i]);
      if (final_pass) waiting.delete();
    endfunction

    protected function void sample_hit(bw_run_info run, int k, tb_param_set_t set, int index);
      tb_hit_t hit;
      hit = env.model.hits[index];
      if (!set.link_mask[hit.link]) cg_outcome.sample(OUTCOME_MASKED, set.policy);
      else if (run.truncated.exists(k)) cg_outcome.sample(OUTCOME_TRUNCATED, set.policy);
      else if (hit.found) cg_outcome.sample(OUTCOME_PLACED, set.policy);
      else cg_outcome.sample(OUTCOME_STALE, set.policy);
    endfunction

    // The 64th pending trigger is the one admitted just before a drop by overflow
    protected function void scan_triggers();
      bw_trig_env trig_env;
      if (!$cast(trig_env, env)) return;
      if (trig_env.events.triggers.size() == 0 ||
          trig_env.events.triggers[0] != first_trigger) begin
        trigger_cursor = 0;
        first_trigger  = trig_env.events.triggers.size() != 0 ? trig_env.events.triggers[0] : null;
      end
      while (trigger_cursor < trig_env.events.triggers.size() &&
             trig_env.events.triggers[trigger_cursor].admission_known) begin
        bw_trigger trigger;
        trigger = trig_env.events.triggers[trigger_cursor];
        if (trigger.outcome == TRIG_OVERFLOWED && !trigger.overflow_or_ignored) begin
          cg_trigger_queue.sample(65);
          if (trigger_cursor > 0 && trig_env.events.triggers[trigger_cursor-1].took_slot)
            cg_trigger_queue.sample(64);
        end
        trigger_cursor++;
      end
    endfunction

    protected function bit triggers_pending();
      bw_trig_env trig_env;
      if (!$cast(trig_env, env) || !run_running()) return 0;
      foreach (trig_env.events.triggers[i])
      if (trig_env.events.triggers[i].outcome == TRIG_PENDING ||
          (trig_env.events.triggers[i].outcome == TRIG_ACCEPTED &&
           trig_env.events.triggers[i].record == null))
        return 1;
      return 0;
    endfunction

    // Decode flags and windows from each record, as the uplink delivered it
    virtual function bit take_record(bw_env env, bw_record record);
      int count;
      bit event_record;
      bit [7:0] flags;
      count = record.items.size();
      if (count < 16) return 0;
      event_record = record.items[0][27:24] == 4'h1;
      flags = record.items[count-8][7:0];
      for (int f = 0; f < 8; f++) begin
        if (!flags[f]) continue;
        if (event_record) cg_flag.sample(-1, f);
        else cg_flag.sample(f, -1);
      end
      if (event_record) sample_window(record);
      else begin
        cg_close.sample(bw_scoreboard::reason_of(flags));
        note_slice_record(record, flags);
      end
      return 0;
    endfunction

    // Keep a slice record until the scoreboard has decided whether it started early
    protected function void note_slice_record(bw_record record, bit [7:0] flags);
      bw_run_info run;
      run = env.model.run;
      if (run == null) return;
      record_runs.push_back(run);
      record_slices.push_back(int'(record.items[1] - run.first_id));
      record_header_flags.push_back(record.items[4][7:0]);
      record_flags.push_back(flags);
    endfunction

    // Sample the close, and a truncation after the first beat, of every early record
    protected function void sample_early_records();
      foreach (record_slices[i]) begin
        bw_run_info run;
        bw_close_e reason;
        int k;
        run = record_runs[i];
        k   = record_slices[i];
        if (!run.record_early.exists(k) || !run.record_early[k]) continue;
        reason = bw_scoreboard::reason_of(record_flags[i]);
        case (reason)
          CLOSE_DEPTH: cg_early.sample(EARLY_DEPTH);
          CLOSE_FORCED: cg_early.sample(EARLY_FORCED);
          CLOSE_STOP: cg_early.sample(EARLY_STOP);
          default: cg_early.sample(EARLY_WATERMARK);
        endcase
        if (record_flags[i][0] && !record_header_flags[i][0]) cg_early.sample(EARLY_TRUNCATION);
      end
      record_runs.delete();
      record_slices.delete();
      record_header_flags.delete();
      record_flags.delete();
    endfunction

    protected function void sample_window(bw_record record);
      bw_run_info run;
      tb_time_t first;
      tb_time_t last;
      int first_slice;
      int last_slice;
      run   = env.model.run;
      first = {record.items[3][15:0], record.items[2]};
      last  = first + record.items[4][20:8] - 1;
      if (run == null || first < run.start_time || record.items[4][20:8] == 0) return;
      first_slice = env.model.slice_of(first);
      last_slice  = env.model.slice_of(last);
      if (first_slice == last_slice) cg_window.sample(0);
      else if (env.model.epoch_of(first_slice) == env.model.epoch_of(last_slice))
        cg_window.sample(1);
      else cg_window.sample(2);
    endfunction

    virtual function void core_reset(bw_env env);
      waiting.delete();
      bucket_run = null;
      hit_cursor = env.model.hits.size();
    endfunction
  endclass
endpackage
