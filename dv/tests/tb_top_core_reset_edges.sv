// Core reset edges in mid-traffic

`timescale 1ps / 1ps

module tb_top_core_reset_edges;
  import bw_tb_pkg::*;

  localparam int unsigned ResetCycles = 300;
  localparam int unsigned AccessLimit = 40;
  localparam time ClkPeriod = 1666ps;
  localparam time RaceMargin = 100ps;
  localparam bit [31:0] IdValue = 32'h4257_5453;
  localparam bit [11:0] RegTrigIgnored = 12'h1DC;
  localparam bit [11:0] RegTrigLate = 12'h1D4;
  localparam int unsigned EarlyLink = 2;
  localparam int unsigned FirstLink = 21;

  bw_tb_harness harness ();

  bw_env env;
  logic [23:0] trigger_timestamp;

  // One pclk period rounded up to whole clk cycles, and a reset long enough
  // for accesses 20 pclk cycles before its release
  int unsigned pclk_cycles;
  int unsigned long_reset;

  // Drive one APB transfer from now, so its setup is sampled at the next pclk
  // edge, and tell whether it ended while the core pin was in reset
  task automatic access_now(input bit write, input bit [11:0] address, input bit [31:0] data,
                            output bit [31:0] rdata, output bit error, output bit done_in_reset,
                            output int unsigned waited);
    harness.apb.psel <= 1'b1;
    harness.apb.penable <= 1'b0;
    harness.apb.pwrite <= write;
    harness.apb.paddr <= address;
    harness.apb.pwdata <= data;
    harness.apb.pstrb <= write ? 4'hF : 4'h0;
    @(posedge harness.pclk);
    harness.apb.penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge harness.pclk);
      waited++;
    end while (!harness.apb.pready && waited < AccessLimit);
    rdata = harness.apb.prdata;
    error = harness.apb.pslverr;
    done_in_reset = !harness.ctl.rst_n;
    harness.apb.psel <= 1'b0;
    harness.apb.penable <= 1'b0;
    bw_report::check(harness.apb.pready, $sformatf(
                     "APB access to %03h got no PREADY in %0d pclk cycles", address, AccessLimit));
  endtask

  // Write STAGE_WINDOW with its setup sampled at the last pclk edge at or before
  // clk edge 4 of the next release, counting from the first clk edge after
  // rst_n rises. The edge times follow from the reset length in env.core_reset.
  task automatic write_at_edge4(input bit [31:0] data, output bit error, output time setup_time,
                                output time edge4_time);
    time asserted;
    time clk_period;
    time pclk_period;
    time last_pclk;
    bit [31:0] rdata;
    bit in_reset;
    int unsigned edges;
    @(negedge harness.ctl.rst_n);
    asserted = $time;
    @(posedge harness.clk);
    clk_period = $time - asserted;
    edge4_time = asserted + (ResetCycles + 5) * clk_period;
    @(posedge harness.pclk);
    last_pclk = $time;
    @(posedge harness.pclk);
    pclk_period = $time - last_pclk;
    while ($time + 2 * pclk_period <= edge4_time) @(posedge harness.pclk);
    setup_time = $time + pclk_period;
    access_now(1'b1, RegStageWindow, data, rdata, error, in_reset, edges);
  endtask

  // Present TRIGGER messages on the timing port until the core pin leaves reset
  task automatic triggers_during_reset(output int unsigned sent);
    sent = 0;
    trigger_timestamp = 24'(env.clock.now);
    force harness.tim.timestamp = trigger_timestamp;
    while (!harness.ctl.rst_n) begin
      @(posedge harness.clk);
      if (!harness.ctl.rst_n) begin
        force harness.tim.valid = 1'b1;
        force harness.tim.kind = 1'b1;
        trigger_timestamp = 24'(env.clock.now);
        sent++;
      end
    end
    release harness.tim.valid;
    release harness.tim.kind;
    release harness.tim.timestamp;
  endtask

  // Stream on every link with records in flight
  task automatic stream_run(bit [31:0] first_id);
    tb_param_set_t set;
    set = tb_default_set();
    set.slice_ticks = 128;
    set.window = 4;
    env.set_traffic(24'hFF_FFFF, 30.0, 1.0, 30.0, 1.0);
    env.set_skew(200, 4);
    // Leave room for the staging writes, which take longer at a slow pclk
    env.start_run(set, env.clock.now + (20 * pclk_cycles > 300 ? 20 * pclk_cycles : 300), first_id);
    env.wait_ticks(8 * 128);
  endtask

  // Expect a register's value after a reset
  task automatic expect_register(bit [11:0] address, bit [31:0] expected, string what);
    bit [31:0] value;
    env.rc.read(address, value);
    bw_report::check(value == expected, $sformatf(
                     "%s: %03h reads %0d, expected %0d", what, address, value, expected));
  endtask

  // Start a write in core reset so that edge 4 of the release falls between
  // edges edge_index - 1 and edge_index of its access phase, counting the
  // first edge with PSEL and PENABLE high as edge 1. The write is served when
  // edge 4 comes before edge 9, and is otherwise answered with PSLVERR at
  // edge 14.
  task automatic check_release_rule(input int unsigned edge_index, input bit [31:0] data);
    time pclk_period = harness.pclk_period;
    int unsigned reset_cycles = ResetCycles > (edge_index + 6) * pclk_cycles ?
        ResetCycles : (edge_index + 6) * pclk_cycles;
    time edge4_time;
    time first_edge;
    time distance;
    bit [31:0] rdata;
    bit error;
    bit in_reset;
    int unsigned edges;
    bit served;
    fork
      env.core_reset(reset_cycles);
      begin
        @(negedge harness.ctl.rst_n);
        edge4_time = $time + (reset_cycles + 5) * ClkPeriod;
        @(posedge harness.pclk);
        while ($time + 2 * pclk_period + (edge_index - 1) * pclk_period < edge4_time) begin
          @(posedge harness.pclk);
        end
        first_edge = $time + 2 * pclk_period;
        bw_report::check(first_edge + (edge_index - 2) * pclk_period < edge4_time, $sformatf(
                         "edge 4 of the release is before edge %0d of the access", edge_index - 1));
        access_now(1'b1, RegStageWindow, data, rdata, error, in_reset, edges);
      end
    join

    // Judge the answer, allowing either where edge 4 meets a pclk edge
    distance = (edge4_time - first_edge) % pclk_period;
    distance = distance < pclk_period - distance ? distance : pclk_period - distance;
    served = edge_index <= 9;
    $display("[%0d] edge 4 between access edges %0d and %0d, %0t from the nearer: %s%0d",
             env.clock.cycle, edge_index - 1, edge_index, distance, error ? "PSLVERR at edge " :
             "served at edge ", edges);
    if (distance < RaceMargin && (edge_index == 9 || edge_index == 10)) begin
      $display("[%0d] edge 4 within %0t of a pclk edge, either answer is allowed", env.clock.cycle,
               RaceMargin);
    end else if (served) begin
      bw_report::check(!error, $sformatf(
                       "write with edge 4 before access edge %0d got PSLVERR", edge_index));
      expect_register(RegStageWindow, data, "write served over the release");
    end else begin
      bw_report::check(error && edges == 14, $sformatf(
                       "edge 4 after access edge %0d: PSLVERR %0d at edge %0d, expected 1 at 14",
                       edge_index - 1, error, edges));
      expect_register(RegStageWindow, 8, "write refused in core reset");
    end
    env.core_reset(40);
  endtask

  initial begin
    bit [31:0] value;
    bit error;
    bit in_reset;
    int unsigned sent;
    time setup_time;
    time edge4_time;
    int unsigned edges;

    env = new("tb_top_core_reset_edges", harness.phy, harness.up, harness.tim, harness.apb,
              harness.ctl);
    env.watchdog_cycles = 900_000;
    env.start();

    // Size the long resets once the harness has set the pclk period
    wait (harness.pclk_period > 0);
    pclk_cycles = int'((harness.pclk_period + ClkPeriod - 1ps) / ClkPeriod);
    long_reset = ResetCycles > 25 * pclk_cycles ? ResetCycles : 25 * pclk_cycles;
    $display("[%0d] pclk period %0t, %0d clk cycles each, long resets of %0d cycles",
             env.clock.cycle, harness.pclk_period, pclk_cycles, long_reset);

    // Check the release rule on either side of access edge 9, and far from it
    $display("[%0d] case 0: writes in core reset around edge 9 of the access", env.clock.cycle);
    check_release_rule(3, 32'd2);
    check_release_rule(9, 32'd3);
    check_release_rule(10, 32'd4);
    check_release_rule(16, 32'd5);

    // Reset with a staged write in flight, then read in the first pclk cycle after it
    stream_run(32'd40);
    $display("[%0d] case 1: write in flight at the reset, read in the first cycle after",
             env.clock.cycle);
    fork
      begin
        access_now(1'b1, RegStageWindow, 32'd3, value, error, in_reset, edges);
        $display("[%0d] write cut by the reset: PSLVERR %0d, ended in reset %0d", env.clock.cycle,
                 error, in_reset);
        if (in_reset) bw_report::check(error, "access that ended in core reset got no PSLVERR");
      end
      begin
        env.wait_cycles(3);
        env.core_reset(ResetCycles);
      end
      begin
        @(posedge harness.ctl.rst_n);
        bw_report::check(!harness.apb.psel, "write cut by the reset still open at the release");
        access_now(1'b0, RegId, 32'h0, value, error, in_reset, edges);
        bw_report::check(
            !error && value == IdValue, $sformatf(
            "read in the first cycle after core reset: PSLVERR %0d, ID %08h", error, value));
        $display("[%0d] read in the first pclk cycle after release: PSLVERR %0d", env.clock.cycle,
                 error);
      end
    join
    expect_register(RegStageWindow, 8, "write cut by core reset");

    // Start accesses well before the release and just before it
    stream_run(32'd400);
    $display("[%0d] case 2: accesses 20 and 5 pclk cycles before the release", env.clock.cycle);
    fork
      env.core_reset(long_reset);
      begin
        @(negedge harness.ctl.rst_n);
        env.wait_cycles(long_reset - 20 * pclk_cycles);
        access_now(1'b1, RegStageWindow, 32'd3, value, error, in_reset, edges);
        bw_report::check(error, "write started 20 pclk cycles before the release got no PSLVERR");
      end
    join
    expect_register(RegStageWindow, 8, "write refused in core reset");
    fork
      env.core_reset(long_reset);
      begin
        @(negedge harness.ctl.rst_n);
        env.wait_cycles(long_reset - 5 * pclk_cycles);
        access_now(1'b1, RegStageWindow, 32'd5, value, error, in_reset, edges);
        bw_report::check(!error, "write started 5 pclk cycles before the release got PSLVERR");
      end
    join
    expect_register(RegStageWindow, 5, "write held over the release");
    env.rc.write(RegStageWindow, 32'd8);

    // Present triggers all through a reset in mid-traffic, and expect none counted
    stream_run(32'd800);
    $display("[%0d] case 3: triggers presented during core reset", env.clock.cycle);
    fork
      env.core_reset(ResetCycles);
      begin
        @(negedge harness.ctl.rst_n);
        triggers_during_reset(sent);
      end
    join
    $display("[%0d] %0d triggers presented during the reset", env.clock.cycle, sent);
    expect_register(RegTrigIgnored, 0, "triggers presented in core reset");
    expect_register(RegTrigLate, 0, "triggers presented in core reset");

    // Present link words and timing messages at edges 4 and 5 of a reset in
    // mid-traffic, with a write set up at the last pclk edge before the core
    // leaves reset at edge 4, which is held and served
    stream_run(32'd1200);
    $display("[%0d] case 4: ports at edges 4 and 5, write set up at edge 4", env.clock.cycle);
    env.fe[EarlyLink].silence(env.clock.now);
    env.fe[FirstLink].silence(env.clock.now);
    env.script_release(EarlyLink, FirstLink, 1'b1);
    fork
      env.core_reset(ResetCycles);
      begin
        write_at_edge4(32'd6, error, setup_time, edge4_time);
        $display("[%0d] write sampled %0t before edge 4: PSLVERR %0d", env.clock.cycle,
                 edge4_time - setup_time, error);
        bw_report::check(setup_time <= edge4_time, "write set up after edge 4");
        bw_report::check(!error, "write set up at edge 4 of the release got PSLVERR");
      end
    join
    expect_register(RegStageWindow, 6, "write held over edge 4");
    env.check_release(EarlyLink, FirstLink, 1'b1);

    // Clear the scripted receivers and the staged window with a second reset.
    // Quiet the links first and let the scripted two send again only after a
    // TIME message, because local time is not loaded after a reset until that
    // message or the next START, while the receiver mirror assumes it is.
    env.quiesce_links();
    env.core_reset(40);
    env.fe[EarlyLink].resume(env.clock.now + 2 * env.time_interval);
    env.fe[FirstLink].resume(env.clock.now + 2 * env.time_interval);

    // Check that a new run after the resets accounts for every hit
    env.rc.staged = tb_default_set();
    stream_run(32'hFFFF_FFF0);
    env.wait_ticks(4 * 128);
    env.stop_and_check();
    env.finish();
  end
endmodule
