// Interrupt causes, enables, pending bits and clears from the APB side

`timescale 1ps / 1ps

module tb_top_irq;
  import bw_tb_pkg::*;

  bw_tb_harness harness ();

  localparam int unsigned Link = 3;
  localparam bit [31:0] AllCauses = 32'h7FF;

  bw_env env;

  task automatic expect_reg(bit [11:0] addr, bit [31:0] expected, string label);
    bit [31:0] value;
    env.rc.read(addr, value);
    bw_report::check(value == expected, $sformatf("%s: %03h reads %08h, expected %08h", label,
                                                  addr, value, expected));
  endtask

  // Let irq cross into pclk, then compare it with the pending bits
  task automatic expect_irq(bit level, string label);
    repeat (4) @(posedge harness.pclk);
    bw_report::check(harness.apb.irq == level, $sformatf("%s: irq %0d, expected %0d", label,
                                                         harness.apb.irq, level));
  endtask

  // Send one word of unknown control type on the link at a given cycle
  function automatic void bad_word_at(longint unsigned cycle);
    tb_word_t word;
    word.data = 32'h3000_0000;
    word.ctrl = 1'b1;
    word.release_cycle = cycle;
    env.fe[Link].words.push_back(word);
  endfunction

  initial begin
    bit [31:0] value;
    bit accepted;
    int unsigned reason;
    tb_param_set_t set;
    int offsets[$];
    bit stayed[$];
    int last_cleared;
    int first_set;
    int unsigned set_count;

    env = new("tb_top_irq", harness.phy, harness.up, harness.tim, harness.apb, harness.ctl);
    env.watchdog_cycles = 400_000;
    env.start();

    // Write enables byte by byte
    env.rc.write(bw_adm_reg::IrqEnable, 32'hFFFF_FFFF, 4'b0001);
    expect_reg(bw_adm_reg::IrqEnable, 32'h0000_00FF, "enable, byte 0");
    env.rc.write(bw_adm_reg::IrqEnable, 32'hFFFF_FFFF, 4'b0010);
    expect_reg(bw_adm_reg::IrqEnable, AllCauses, "enable, byte 1");
    env.rc.write(bw_adm_reg::IrqEnable, 32'h0, 4'b0000);
    expect_reg(bw_adm_reg::IrqEnable, AllCauses, "enable, no strobe");
    env.rc.write(bw_adm_reg::IrqEnable, 32'h0, 4'b0010);
    expect_reg(bw_adm_reg::IrqEnable, 32'h0000_00FF, "enable, byte 1 cleared");
    env.rc.write(bw_adm_reg::IrqEnable, 32'h0);
    expect_irq(0, "no cause");

    // Refuse a commit with no run: cause 1, masked until enabled
    env.rc.commit_at_slice(32'd5, accepted, reason);
    bw_report::check(!accepted && reason == 8, $sformatf("commit without a run: reason %0d",
                                                         reason));
    expect_reg(bw_adm_reg::IrqStatus, 32'h002, "refused commit");
    expect_reg(bw_adm_reg::IrqPending, 32'h000, "refused commit, masked");
    expect_irq(0, "refused commit, masked");
    env.rc.write(bw_adm_reg::IrqEnable, 32'h002);
    expect_reg(bw_adm_reg::IrqPending, 32'h002, "refused commit, enabled");
    expect_irq(1, "refused commit, enabled");

    // Clear only with the strobe of the cause's byte
    env.rc.write(bw_adm_reg::IrqStatus, AllCauses, 4'b0000);
    expect_reg(bw_adm_reg::IrqStatus, 32'h002, "clear without strobes");
    env.rc.write(bw_adm_reg::IrqStatus, AllCauses, 4'b0010);
    expect_reg(bw_adm_reg::IrqStatus, 32'h002, "clear of byte 1");
    env.rc.write(bw_adm_reg::IrqStatus, 32'h001, 4'b0001);
    expect_reg(bw_adm_reg::IrqStatus, 32'h002, "clear of another bit");
    env.rc.write(bw_adm_reg::IrqStatus, 32'h002, 4'b0001);
    expect_reg(bw_adm_reg::IrqStatus, 32'h000, "clear of byte 0");
    expect_irq(0, "cleared");

    // Start a run with one link sending idles: cause 0
    set = tb_default_set();
    set.link_mask = 24'h1 << Link;
    env.set_traffic(set.link_mask, 1.0, 1.0, 0.0, 1.0, 4);
    env.fe[Link].gap_chance = 0.0;
    env.rc.write(bw_adm_reg::IrqEnable, AllCauses);
    env.start_run(set, 48'h0000_0B00_0000, 32'd0);
    env.fe[Link].quiet = 1;
    expect_reg(bw_adm_reg::IrqStatus, 32'h001, "run start");
    env.wait_ticks(200);
    env.rc.write(bw_adm_reg::IrqStatus, 32'h001);

    // Raise cause 5 at a sweep of cycles around its clear. A cause raised
    // after the clear must stay set, one raised well before it must not.
    for (int trial = 0; trial < 48; trial++) begin
      int offset;
      longint unsigned inject_cycle;
      env.wait_ticks(20);
      @(posedge harness.pclk);
      inject_cycle = env.clock.cycle + 2 * trial;
      bad_word_at(inject_cycle);
      env.rc.write(bw_adm_reg::IrqStatus, 32'h020);
      offset = int'(inject_cycle) - int'(env.rc.setup_cycle);
      env.wait_cycles(200);
      env.rc.read(bw_adm_reg::IrqStatus, value);
      offsets.push_back(offset);
      stayed.push_back(value[5]);
      env.rc.write(bw_adm_reg::IrqStatus, 32'h020);
    end

    // Find the band in which the raise and the clear meet
    last_cleared = -1000;
    first_set = 1000;
    set_count = 0;
    foreach (offsets[i]) begin
      if (!stayed[i] && offsets[i] > last_cleared) last_cleared = offsets[i];
      if (stayed[i] && offsets[i] < first_set) first_set = offsets[i];
      if (stayed[i]) set_count++;
    end
    $display("[%0d] tb_top_irq: %0d of %0d raises stayed set, cleared up to offset %0d, set from %0d",
             env.clock.cycle, set_count, offsets.size(), last_cleared, first_set);
    bw_report::check(set_count != 0 && set_count != offsets.size(),
                     "the sweep did not cross the clear");
    bw_report::check(last_cleared - first_set <= 4, $sformatf(
                     "raises at offsets %0d to %0d were both kept and lost", first_set,
                     last_cleared));

    // Stop the run: cause 2
    env.quiesce_links();
    env.rc.run_stop();
    env.rc.wait_drained();
    env.rc.read(bw_adm_reg::IrqStatus, value);
    bw_report::check((value & 32'h7DF) == 32'h004, $sformatf("IRQ_STATUS %08h after drain", value));
    expect_irq(1, "drained");
    env.rc.write(bw_adm_reg::IrqStatus, AllCauses);
    expect_reg(bw_adm_reg::IrqStatus, 32'h000, "all cleared");
    expect_reg(bw_adm_reg::IrqPending, 32'h000, "all cleared");
    expect_irq(0, "all cleared");
    env.finish();
  end
endmodule
