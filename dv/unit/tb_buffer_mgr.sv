// Buffer manager unit testbench

`timescale 1ns / 1ps

module tb_buffer_mgr;
  import bw_pkg::*;

  localparam int unsigned Lanes = NumUplinks;
  localparam int unsigned CodewordsPerPage = HitsPerPage / 2;
  localparam int unsigned DataColumns = 15;
  localparam int unsigned MacroWidth = 39;
  localparam int unsigned ChainMacroDepth = 256;
  localparam int unsigned ChainMacroWidth = 32;
  localparam int unsigned ChainMacroRows = NumSlots * NumLinks / ChainMacroDepth;
  localparam int unsigned ChainMacroColumns = 2;
  localparam int unsigned ChainCheckW = 8;
  localparam int unsigned ChainStoredW = ChainDescW + ChainCheckW;
  localparam int unsigned WaitLimit = 40000;
  localparam int unsigned EccEventLimit = 1000;
  localparam int unsigned RaceChainPages = 2;
  localparam int unsigned RaceMinimumPerRound = NumLinks / 2;
  localparam real MinRate = 0.2;
  localparam real LastPageRate = 0.9;

  typedef enum {
    PAGE_POOL,
    PAGE_HELD,
    PAGE_LOST
  } page_state_e;

  typedef struct packed {
    rd_req_t req;
    chain_desc_t chain;
    page_data_t data;
    page_desc_t desc;
    logic [CodewordsPerPage-1:0] data_unc;
    logic desc_unc;
    logic data_cor;
    logic desc_cor;
    slot_t owner;
  } lane_op_t;

  logic clk;
  logic rst_n;

  // DUT ports
  logic [1:0] bm_pa_page_valid;
  page_t [1:0] bm_pa_page;
  logic [1:0] pa_bm_page_take;
  logic cfg_bm_restart;
  logic pa_bm_wr_valid;
  wr_req_t pa_bm_wr;
  logic bm_pa_wr_ready;
  logic bm_st_flush_valid;
  logic bm_chain_final_valid;
  chain_final_t bm_chain_final;
  slot_t bm_st_flush_slot;
  logic st_bm_rel_valid;
  release_req_t st_bm_rel;
  logic bm_st_rel_ready;
  logic bm_st_rel_done_valid;
  slot_t bm_st_rel_done_slot;
  logic [Lanes-1:0] fmt_bm_req_valid;
  rd_req_t [Lanes-1:0] fmt_bm_req;
  logic [Lanes-1:0] bm_fmt_req_ready;
  logic [Lanes-1:0] bm_fmt_rsp_valid;
  rd_rsp_t [Lanes-1:0] bm_fmt_rsp;
  occupancy_t bm_mon_occupancy;
  ecc_event_t bm_mon_ecc;

  // Reference model
  page_state_e page_state[NumPages];
  page_data_t page_data_m[NumPages];
  page_desc_t page_desc_m[NumPages];
  chain_desc_t chain_m[NumSlots][NumLinks];
  int held_count;
  int lost_expected;
  int errors;
  int checks;

  // Driver queues and handshake records
  int take_demand;
  int take_rate;
  page_t taken_pages[$];
  wr_req_t write_q[$];
  release_req_t release_q[$];
  lane_op_t lane_q[Lanes][$];
  lane_op_t lane_expect[Lanes][$];
  longint lane_transfer_cycle[Lanes][$];
  longint read_latency_min;
  longint read_latency_max;
  lane_op_t lane_current[Lanes];
  int lane_gap;
  int write_gap;
  bit wr_accepted;
  logic [SlotW+LinkW-1:0] finals_expected[$];
  int split_page_first;
  int split_chain_first;
  bit rel_accepted;
  bit [Lanes-1:0] lane_accepted;
  int flush_count[NumSlots];
  int rel_done_count[NumSlots];
  int reads_pending[NumSlots];
  ecc_event_t ecc_seen[$];
  longint cycle;
  int lane_done_reads[Lanes];
  int writes_landed_pages;

  // Free-list coverage, read from inside the design
  int splices_locked;
  int splice_met_chase;
  int chase_after_splice;
  bit claim_met_chase;
  logic [1:0] list_state_last[4];
  localparam logic [1:0] ListChaseReq = 2'd1;
  localparam logic [1:0] ListChaseWait = 2'd2;
  localparam logic [1:0] ListSplice = 2'd3;

  // ECC injection
  bit poke_go;
  bit poke_desc;
  int poke_bank;
  int poke_column;
  int poke_row;
  int poke_bit;
  bit chain_poke_go;
  int chain_poke_row;
  int chain_poke_column;
  int chain_poke_address;
  int chain_poke_bit;
  logic [63:0] code_probe_data;
  logic [71:0] code_probe_codeword;

  bw_buffer_mgr u_dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .bm_pa_page_valid    (bm_pa_page_valid),
      .bm_pa_page          (bm_pa_page),
      .pa_bm_page_take     (pa_bm_page_take),
      .pa_bm_wr_valid      (pa_bm_wr_valid),
      .pa_bm_wr            (pa_bm_wr),
      .bm_pa_wr_ready      (bm_pa_wr_ready),
      .bm_st_flush_valid   (bm_st_flush_valid),
      .bm_st_flush_slot    (bm_st_flush_slot),
      .bm_chain_final_valid(bm_chain_final_valid),
      .bm_chain_final      (bm_chain_final),
      .st_bm_rel_valid     (st_bm_rel_valid),
      .st_bm_rel           (st_bm_rel),
      .bm_st_rel_ready     (bm_st_rel_ready),
      .bm_st_rel_done_valid(bm_st_rel_done_valid),
      .bm_st_rel_done_slot (bm_st_rel_done_slot),
      .cfg_bm_restart      (cfg_bm_restart),
      .fmt_bm_req_valid    (fmt_bm_req_valid),
      .fmt_bm_req          (fmt_bm_req),
      .bm_fmt_req_ready    (bm_fmt_req_ready),
      .bm_fmt_rsp_valid    (bm_fmt_rsp_valid),
      .bm_fmt_rsp          (bm_fmt_rsp),
      .bm_mon_occupancy    (bm_mon_occupancy),
      .bm_mon_ecc          (bm_mon_ecc)
  );

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Flip one bit of a RAM row through the macro models
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_poke
    for (genvar column = 0; column < DataColumns; column++) begin : g_data
      always @(poke_go) begin
        if (!poke_desc && poke_bank == bank && poke_column == column) begin
          u_dut.g_bank[bank].u_bank.u_data_ram.g_macros.g_row[0].g_column[column].g_2048x39.u_macro.mem[poke_row][poke_bit] =
              !u_dut.g_bank[bank].u_bank.u_data_ram.g_macros.g_row[0].g_column[column].g_2048x39.u_macro.mem[poke_row][poke_bit];
        end
      end
    end

    always @(poke_go) begin
      if (poke_desc && poke_bank == bank) begin
        u_dut.g_bank[bank].u_bank.u_desc_ram.g_macros.g_row[0].g_column[0].g_2048x39.u_macro.mem[poke_row][poke_bit] =
            !u_dut.g_bank[bank].u_bank.u_desc_ram.g_macros.g_row[0].g_column[0].g_2048x39.u_macro.mem[poke_row][poke_bit];
      end
    end
  end

  // Flip one stored bit of a chain descriptor. The word holds the descriptor in bits [53:0] and
  // the check bits in [61:54], two macro columns wide and tiled over three macro rows.
  for (genvar row = 0; row < ChainMacroRows; row++) begin : g_chain_poke
    for (genvar column = 0; column < ChainMacroColumns; column++) begin : g_column
      always @(chain_poke_go) begin
        if (chain_poke_row == row && chain_poke_column == column) begin
          u_dut.u_chain.u_chain_ram.g_macros.g_row[row].g_column[column].g_256x32.u_macro.mem[chain_poke_address][chain_poke_bit] =
              !u_dut.u_chain.u_chain_ram.g_macros.g_row[row].g_column[column].g_256x32.u_macro.mem[chain_poke_address][chain_poke_bit];
        end
      end
    end
  end

  task automatic flip_chain_bit(slot_t slot, link_t link, int bit_index);
    int entry;
    entry = int'(slot) * NumLinks + int'(link);
    chain_poke_row = entry / ChainMacroDepth;
    chain_poke_address = entry % ChainMacroDepth;
    chain_poke_column = bit_index / ChainMacroWidth;
    chain_poke_bit = bit_index % ChainMacroWidth;
    chain_poke_go = !chain_poke_go;
    #0.1;
  endtask

  // Check bits of one data word, from the shared (72,64) encoder
  bw_secded64_enc u_code_probe (
      .data_in     (code_probe_data),
      .codeword_out(code_probe_codeword)
  );

  task automatic code_column(int data_bit, output logic [ChainCheckW-1:0] column);
    code_probe_data = 64'd1 << data_bit;
    #0.1;
    column = code_probe_codeword[64+:ChainCheckW];
  endtask

  task automatic flip_data_bit(page_t page, int codeword, int bit_index);
    int row_bit;
    row_bit = codeword * 72 + bit_index;
    poke_desc = 1'b0;
    poke_bank = int'(page[PageW-1:RowW]);
    poke_row = int'(page[RowW-1:0]);
    poke_column = row_bit / MacroWidth;
    poke_bit = row_bit % MacroWidth;
    poke_go = !poke_go;
    #0.1;
  endtask

  task automatic flip_desc_bit(page_t page, int bit_index);
    poke_desc = 1'b1;
    poke_bank = int'(page[PageW-1:RowW]);
    poke_row = int'(page[RowW-1:0]);
    poke_column = 0;
    poke_bit = bit_index;
    poke_go = !poke_go;
    #0.1;
  endtask

  // Report a failed check
  function automatic void fail(string message);
    errors++;
    $error("[%0d] %s", cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endfunction

  // Observe every handshake at the clock edge
  always @(posedge clk) begin
    if (rst_n) begin
      cycle++;

      // Pages handed out
      for (int index = 0; index < 2; index++) begin
        if (pa_bm_page_take[index]) begin
          page_t page;
          page = bm_pa_page[index];
          check(page_state[page] == PAGE_POOL, $sformatf(
                "page %0d handed out while %s", page, page_state[page].name()));
          page_state[page] = PAGE_HELD;
          held_count++;
          taken_pages.push_back(page);
        end
      end

      // Write path and release
      if (bm_chain_final_valid) begin
        if (finals_expected.size() == 0) begin
          fail($sformatf(
               "chain %0d/%0d reported final with no descriptor written",
               bm_chain_final.slot,
               bm_chain_final.link
               ));
        end else begin
          logic [SlotW+LinkW-1:0] expected;
          expected = finals_expected.pop_front();
          check({bm_chain_final.slot, bm_chain_final.link} == expected, $sformatf(
                "chain %0d/%0d reported final, expected %0d/%0d",
                bm_chain_final.slot,
                bm_chain_final.link,
                expected[SlotW+LinkW-1:LinkW],
                expected[LinkW-1:0]
                ));
        end
      end
      if (pa_bm_wr_valid && bm_pa_wr_ready) begin
        wr_accepted = 1'b1;
        if (pa_bm_wr.kind == WR_LAST) begin
          finals_expected.push_back({pa_bm_wr.slot, pa_bm_wr.link});
        end
      end
      if (u_dut.wr_head_valid_q && u_dut.wr_head_page_done_q && !u_dut.wr_head_chain_done_q) begin
        split_page_first++;
      end
      if (u_dut.wr_head_valid_q && u_dut.wr_head_chain_done_q && !u_dut.wr_head_page_done_q) begin
        split_chain_first++;
      end
      if (bm_st_flush_valid) begin
        flush_count[bm_st_flush_slot]++;
      end
      if (st_bm_rel_valid && bm_st_rel_ready) begin
        rel_accepted = 1'b1;
      end
      if (bm_st_rel_done_valid) begin
        rel_done_count[bm_st_rel_done_slot]++;
      end

      // Lane requests and responses
      for (int lane = 0; lane < Lanes; lane++) begin
        if (bm_fmt_rsp_valid[lane]) begin
          if (lane_expect[lane].size() == 0) begin
            fail($sformatf("lane %0d response without request", lane));
          end else begin
            longint latency;
            latency = cycle - lane_transfer_cycle[lane].pop_front();
            read_latency_min = (latency < read_latency_min) ? latency : read_latency_min;
            read_latency_max = (latency > read_latency_max) ? latency : read_latency_max;
            check_response(lane, lane_expect[lane].pop_front());
          end
        end
        if (fmt_bm_req_valid[lane] && bm_fmt_req_ready[lane]) begin
          lane_accepted[lane] = 1'b1;
          lane_expect[lane].push_back(lane_current[lane]);
          lane_transfer_cycle[lane].push_back(cycle);
        end
      end

      // Error events and conservation
      if (bm_mon_ecc.corrected || bm_mon_ecc.uncorrectable) begin
        ecc_seen.push_back(bm_mon_ecc);
      end
      if (32'(bm_mon_occupancy.used) + 32'(bm_mon_occupancy.free) +
          32'(bm_mon_occupancy.lost) != NumPages) begin
        fail($sformatf(
             "used %0d + free %0d + lost %0d is not %0d",
             bm_mon_occupancy.used,
             bm_mon_occupancy.free,
             bm_mon_occupancy.lost,
             NumPages
             ));
      end

      // Count splices that claimed a list while its chase was reading the head
      if (u_dut.u_free.splice_claim) begin
        logic [1:0] target_state;
        target_state = 2'(u_dut.u_free.list_state_q[u_dut.u_free.splice_target_q]);
        if (target_state == ListChaseReq || target_state == ListChaseWait) begin
          claim_met_chase = 1'b1;
        end
      end
      if (u_dut.u_free.splice_lock) begin
        splices_locked++;
        if (claim_met_chase) begin
          splice_met_chase++;
        end
        claim_met_chase = 1'b0;
      end

      // Count chases started on a list just after its splice landed
      for (int list = 0; list < 4; list++) begin
        if (list_state_last[list] == ListSplice && u_dut.u_free.chase_start[list]) begin
          chase_after_splice++;
        end
        list_state_last[list] = 2'(u_dut.u_free.list_state_q[list]);
      end
    end else begin
      claim_met_chase = 1'b0;
    end
  end

  function automatic void check_response(int lane, lane_op_t op);
    rd_rsp_t rsp;
    rsp = bm_fmt_rsp[lane];
    lane_done_reads[lane]++;
    reads_pending[op.owner]--;
    check(rsp.kind == op.req.kind, $sformatf(
          "lane %0d response kind %0d, expected %0d", lane, rsp.kind, op.req.kind));
    if (op.req.kind == RD_CHAIN) begin
      check(rsp.desc_uncorrectable == op.desc_unc && rsp.desc_corrected == op.desc_cor, $sformatf(
            "lane %0d chain (%0d,%0d) flags %b%b, expected %b%b",
            lane,
            op.req.slot,
            op.req.link,
            rsp.desc_uncorrectable,
            rsp.desc_corrected,
            op.desc_unc,
            op.desc_cor
            ));
      if (!op.desc_unc) begin
        check(rsp.chain == op.chain, $sformatf(
              "lane %0d chain (%0d,%0d) read %h, expected %h",
              lane,
              op.req.slot,
              op.req.link,
              rsp.chain,
              op.chain
              ));
      end
      return;
    end
    check(rsp.data_uncorrectable == op.data_unc, $sformatf(
          "lane %0d page %0d uncorrectable flags %b, expected %b",
          lane,
          op.req.page,
          rsp.data_uncorrectable,
          op.data_unc
          ));
    check(rsp.desc_uncorrectable == op.desc_unc, $sformatf(
          "lane %0d page %0d descriptor flag %b, expected %b",
          lane,
          op.req.page,
          rsp.desc_uncorrectable,
          op.desc_unc
          ));
    check(rsp.data_corrected == op.data_cor && rsp.desc_corrected == op.desc_cor, $sformatf(
          "lane %0d page %0d corrected flags %b%b, expected %b%b",
          lane,
          op.req.page,
          rsp.data_corrected,
          rsp.desc_corrected,
          op.data_cor,
          op.desc_cor
          ));
    for (int codeword = 0; codeword < CodewordsPerPage; codeword++) begin
      if (!op.data_unc[codeword]) begin
        check(rsp.data[codeword*64+:64] == op.data[codeword*64+:64], $sformatf(
              "lane %0d page %0d codeword %0d read %h, expected %h",
              lane,
              op.req.page,
              codeword,
              rsp.data[codeword*64+:64],
              op.data[codeword*64+:64]
              ));
      end
    end
    if (!op.desc_unc) begin
      check(rsp.desc == op.desc, $sformatf(
            "lane %0d page %0d descriptor %h, expected %h", lane, op.req.page, rsp.desc, op.desc));
    end
  endfunction

  // Take pages on demand
  always @(negedge clk) begin
    pa_bm_page_take <= 2'b00;
    if (rst_n && take_demand > 0 && bm_pa_page_valid[0] && ($urandom % 100) < take_rate) begin
      if (take_demand > 1 && bm_pa_page_valid[1] && $urandom % 2 == 1) begin
        pa_bm_page_take <= 2'b11;
        take_demand -= 2;
      end else begin
        pa_bm_page_take <= 2'b01;
        take_demand -= 1;
      end
    end
  end

  // Drive the write path
  always @(negedge clk) begin
    if (!rst_n) begin
      pa_bm_wr_valid <= 1'b0;
      wr_accepted = 1'b0;
    end else begin
      logic load;
      load = !pa_bm_wr_valid;
      if (pa_bm_wr_valid && wr_accepted) begin
        wr_accepted = 1'b0;
        load = 1'b1;
        pa_bm_wr_valid <= 1'b0;
      end
      if (load && write_q.size() != 0 && ($urandom % 100) >= write_gap) begin
        pa_bm_wr <= write_q.pop_front();
        pa_bm_wr_valid <= 1'b1;
      end
    end
  end

  // Drive releases
  always @(negedge clk) begin
    if (!rst_n) begin
      st_bm_rel_valid <= 1'b0;
      rel_accepted = 1'b0;
    end else begin
      logic load;
      load = !st_bm_rel_valid;
      if (st_bm_rel_valid && rel_accepted) begin
        rel_accepted = 1'b0;
        load = 1'b1;
        st_bm_rel_valid <= 1'b0;
      end
      if (load && release_q.size() != 0) begin
        st_bm_rel <= release_q.pop_front();
        st_bm_rel_valid <= 1'b1;
      end
    end
  end

  // Drive the four lanes
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    always @(negedge clk) begin
      if (!rst_n) begin
        fmt_bm_req_valid[lane] <= 1'b0;
        lane_accepted[lane] = 1'b0;
      end else begin
        logic load;
        load = !fmt_bm_req_valid[lane];
        if (fmt_bm_req_valid[lane] && lane_accepted[lane]) begin
          lane_accepted[lane] = 1'b0;
          load = 1'b1;
          fmt_bm_req_valid[lane] <= 1'b0;
        end
        if (load && lane_q[lane].size() != 0 && ($urandom % 100) >= lane_gap) begin
          lane_current[lane] = lane_q[lane].pop_front();
          fmt_bm_req[lane] <= lane_current[lane].req;
          fmt_bm_req_valid[lane] <= 1'b1;
        end
      end
    end
  end

  // Wait helpers
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_pages(int count, output page_t pages[$]);
    int waited;
    waited = 0;
    take_demand += count;
    while (taken_pages.size() < count) begin
      @(negedge clk);
      waited++;
      if (waited > WaitLimit) begin
        $fatal(1, "timed out waiting for %0d pages (demand %0d)", count, take_demand);
      end
    end
    pages.delete();
    repeat (count) pages.push_back(taken_pages.pop_front());
  endtask

  task automatic wait_flush(slot_t slot, int count_before);
    int waited;
    waited = 0;
    while (flush_count[slot] == count_before) begin
      @(negedge clk);
      waited++;
      if (waited > WaitLimit) begin
        $fatal(1, "timed out waiting for flush of slot %0d", slot);
      end
    end
  endtask

  task automatic wait_release(slot_t slot, int count_before);
    int waited;
    waited = 0;
    while (rel_done_count[slot] == count_before) begin
      @(negedge clk);
      waited++;
      if (waited > WaitLimit) begin
        $fatal(1, "timed out waiting for release of slot %0d", slot);
      end
    end
  endtask

  task automatic wait_reads(slot_t slot);
    int waited;
    waited = 0;
    while (reads_pending[slot] != 0) begin
      @(negedge clk);
      waited++;
      if (waited > WaitLimit) begin
        $fatal(1, "timed out waiting for %0d reads of slot %0d", reads_pending[slot], slot);
      end
    end
  endtask

  task automatic wait_ecc_events(int count, string label);
    int waited;
    waited = 0;
    while (ecc_seen.size() < count) begin
      @(negedge clk);
      waited++;
      if (waited > EccEventLimit) begin
        fail($sformatf(
             "%s: %0d ECC events after %0d cycles, expected %0d",
             label,
             ecc_seen.size(),
             EccEventLimit,
             count
             ));
        return;
      end
    end
  endtask

  // Wait until no request, error event or free-list step is in flight, so that counts are final
  function automatic bit block_quiet();
    bit quiet;
    quiet = write_q.size() == 0 && !pa_bm_wr_valid && release_q.size() == 0 &&
        !st_bm_rel_valid && !u_dut.rel_in_valid && !u_dut.u_release.busy_q &&
        !cfg_bm_restart && !u_dut.restart_q && !u_dut.u_free.restart_pending_q;
    for (int lane = 0; lane < Lanes; lane++) begin
      quiet &= lane_q[lane].size() == 0 && lane_expect[lane].size() == 0;
    end
    for (int slot = 0; slot < NumSlots; slot++) begin
      quiet &= reads_pending[slot] == 0;
    end
    for (int source = 0; source <= NumBanks; source++) begin
      quiet &= u_dut.ecc_count[source] == '0;
    end
    quiet &= u_dut.u_free.chases_open == '0 && !u_dut.u_free.splice_active_q;
    quiet &= u_dut.u_free.queue_count_q == 5'(ReadyQueueDepth) ||
        (u_dut.u_free.fresh_left == '0 && u_dut.u_free.list_count_q == '0);
    return quiet;
  endfunction

  task automatic wait_quiet(string label);
    int waited;
    int settled;
    waited  = 0;
    settled = 0;
    while (settled < 2) begin
      @(negedge clk);
      settled = block_quiet() ? settled + 1 : 0;
      waited++;
      if (waited > WaitLimit) begin
        fail($sformatf("%s: the block never went quiet", label));
        return;
      end
    end
  endtask

  task automatic wait_writes_drained();
    int waited;
    waited = 0;
    while (write_q.size() != 0 || pa_bm_wr_valid) begin
      @(negedge clk);
      waited++;
      if (waited > WaitLimit) begin
        $fatal(1, "timed out draining the write path");
      end
    end
  endtask

  // Build a chain in the model and queue its writes
  function automatic page_data_t random_page_data();
    page_data_t data;
    data = '0;
    for (int hit = 0; hit < HitsPerPage; hit++) begin
      data[hit*HitWordW+:HitWordW] = {1'b0, 31'($urandom)};
    end
    return data;
  endfunction

  task automatic build_chain(slot_t slot, link_t link, page_t pages[$]);
    chain_desc_t chain;
    wr_req_t last;
    int hits;
    hits = 0;
    last = '0;
    foreach (pages[index]) begin
      page_desc_t desc;
      wr_req_t wr;
      int count;
      count = (index == pages.size() - 1) ? 1 + $urandom % HitsPerPage : HitsPerPage;
      desc  = '0;
      if (index == pages.size() - 1) begin
        desc.next_page = page_t'($urandom);
      end else begin
        desc.next_valid = 1'b1;
        desc.next_page  = pages[index+1];
      end
      desc.hit_count = 5'(count);
      desc.first_tick = tick_t'($urandom);
      page_desc_m[pages[index]] = desc;
      page_data_m[pages[index]] = random_page_data();
      hits += count;
      wr = '0;
      wr.kind = WR_PAGE;
      wr.page = pages[index];
      wr.data = page_data_m[pages[index]];
      wr.desc = desc;
      if (index == pages.size() - 1) begin
        last = wr;
      end else begin
        write_q.push_back(wr);
      end
    end
    chain.head = pages[0];
    chain.tail = pages[pages.size()-1];
    chain.pages = ChainPagesW'(pages.size());
    chain.hits = ChainHitsW'(hits);
    chain_m[slot][link] = chain;

    // Send the last page with the descriptor
    last.kind = WR_LAST;
    last.slot = slot;
    last.link = link;
    last.chain = chain;
    write_q.push_back(last);
  endtask

  task automatic queue_flush(slot_t slot);
    wr_req_t wr;
    wr = '0;
    wr.kind = WR_FLUSH;
    wr.slot = slot;
    write_q.push_back(wr);
  endtask

  // Queue lane reads and their expected results
  task automatic queue_chain_read(int lane, slot_t slot, link_t link, logic desc_unc = 1'b0,
                                  logic desc_cor = 1'b0);
    lane_op_t op;
    op = '0;
    op.req.kind = RD_CHAIN;
    op.req.slot = slot;
    op.req.link = link;
    op.req.page = page_t'($urandom);
    op.chain = chain_m[slot][link];
    op.desc_unc = desc_unc;
    op.desc_cor = desc_cor;
    op.owner = slot;
    reads_pending[slot]++;
    lane_q[lane].push_back(op);
  endtask

  task automatic queue_page_read(int lane, slot_t owner, page_t page,
                                 logic [CodewordsPerPage-1:0] data_unc = '0, logic desc_unc = 1'b0,
                                 logic data_cor = 1'b0, logic desc_cor = 1'b0);
    lane_op_t op;
    op = '0;
    op.req.kind = RD_PAGE;
    op.req.slot = slot_t'($urandom);
    op.req.link = link_t'($urandom);
    op.req.page = page;
    op.data = page_data_m[page];
    op.desc = page_desc_m[page];
    op.data_unc = data_unc;
    op.desc_unc = desc_unc;
    op.data_cor = data_cor;
    op.desc_cor = desc_cor;
    op.owner = owner;
    reads_pending[owner]++;
    lane_q[lane].push_back(op);
  endtask

  // Return a slot's chains and update the model
  // A chain whose descriptor is uncorrectable (stranded) is neither spliced nor counted as lost,
  // so its pages stay used.
  task automatic release_slot(slot_t slot, link_mask_t chain_mask, link_mask_t poison_mask,
                              page_t chain_pages[NumLinks][$], link_mask_t stranded_mask = '0);
    release_req_t rel;
    int count_before;
    count_before = rel_done_count[slot];
    for (int link = 0; link < NumLinks; link++) begin
      if (chain_mask[link] && !stranded_mask[link]) begin
        for (int index = 0; index < chain_pages[link].size(); index++) begin
          page_state[chain_pages[link][index]] = poison_mask[link] ? PAGE_LOST : PAGE_POOL;
        end
        held_count -= chain_pages[link].size();
        if (poison_mask[link]) begin
          lost_expected += chain_pages[link].size();
        end
      end
    end
    rel.slot = slot;
    rel.chain_mask = chain_mask;
    rel.poison_mask = poison_mask;
    release_q.push_back(rel);
    wait_release(slot, count_before);
  endtask

  // Run one slice: allocate, write, flush, read back and release
  task automatic run_slice(slot_t slot, int max_links, int max_pages, bit reads, bit poison);
    link_mask_t chain_mask;
    link_mask_t poison_mask;
    page_t chain_pages[NumLinks][$];
    page_t pages[$];
    int page_counts[NumLinks];
    int total;
    int links;
    int flushes;

    chain_mask = '0;
    links = 1 + $urandom % max_links;
    repeat (links) chain_mask[$urandom%NumLinks] = 1'b1;
    total = 0;
    for (int link = 0; link < NumLinks; link++) begin
      page_counts[link] = chain_mask[link] ? 1 + $urandom % max_pages : 0;
      total += page_counts[link];
    end

    wait_pages(total, pages);
    for (int link = 0; link < NumLinks; link++) begin
      repeat (page_counts[link]) chain_pages[link].push_back(pages.pop_front());
      if (chain_mask[link]) begin
        build_chain(slot, link_t'(link), chain_pages[link]);
      end
    end
    flushes = flush_count[slot];
    queue_flush(slot);
    wait_flush(slot, flushes);

    if (reads) begin
      for (int link = 0; link < NumLinks; link++) begin
        if (chain_mask[link]) begin
          int lane;
          lane = $urandom % Lanes;
          queue_chain_read(lane, slot, link_t'(link));
          for (int index = 0; index < chain_pages[link].size(); index++) begin
            queue_page_read(lane, slot, chain_pages[link][index]);
          end
        end
      end
      wait_reads(slot);
    end

    poison_mask = '0;
    if (poison && $urandom % 4 == 0) begin
      for (int link = 0; link < NumLinks; link++) begin
        if (chain_mask[link] && poison_mask == '0) begin
          poison_mask[link] = 1'b1;
        end
      end
    end
    release_slot(slot, chain_mask, poison_mask, chain_pages);
  endtask

  // Compare occupancy with the model once the block is idle
  task automatic check_idle(string label);
    int queued;
    wait_quiet(label);
    queued = NumPages - lost_expected - held_count;
    if (queued > ReadyQueueDepth) begin
      queued = ReadyQueueDepth;
    end
    check(int'(bm_mon_occupancy.lost) == lost_expected, $sformatf(
          "%s: lost %0d, expected %0d", label, bm_mon_occupancy.lost, lost_expected));
    check(int'(bm_mon_occupancy.used) == held_count + queued, $sformatf(
          "%s: used %0d, expected %0d held + %0d queued",
          label,
          bm_mon_occupancy.used,
          held_count,
          queued
          ));
    check(int'(bm_mon_occupancy.free) == NumPages - held_count - queued - lost_expected, $sformatf(
          "%s: free %0d", label, bm_mon_occupancy.free));
    check(finals_expected.size() == 0, $sformatf(
          "%s: %0d chains written but not reported final", label, finals_expected.size()));
    $display("[%0d] %s: used %0d free %0d lost %0d", cycle, label, bm_mon_occupancy.used,
             bm_mon_occupancy.free, bm_mon_occupancy.lost);
  endtask

  // Reset the block and the model
  task automatic reset_model();
    for (int page = 0; page < NumPages; page++) begin
      page_state[page] = PAGE_POOL;
    end
    held_count = 0;
    lost_expected = 0;
    take_demand = 0;
    taken_pages.delete();
    write_q.delete();
    release_q.delete();
    for (int lane = 0; lane < Lanes; lane++) begin
      lane_q[lane].delete();
      lane_expect[lane].delete();
      lane_transfer_cycle[lane].delete();
    end
    for (int slot = 0; slot < NumSlots; slot++) begin
      reads_pending[slot] = 0;
    end
    ecc_seen.delete();
    finals_expected.delete();
  endtask

  task automatic apply_reset();
    @(negedge clk);
    #2 rst_n = 1'b0;
    reset_model();
    wait_cycles(4);
    rst_n = 1'b1;
  endtask

  // Random traffic from four slot streams
  task automatic test_random(int slices_per_stream);
    $display("[%0d] random traffic: 4 streams x %0d slices", cycle, slices_per_stream);
    take_rate = 70;
    write_gap = 20;
    lane_gap  = 30;
    for (int stream = 0; stream < 4; stream++) begin
      fork
        automatic int stream_index = stream;
        begin
          for (int slice = 0; slice < slices_per_stream; slice++) begin
            run_slice(slot_t'(stream_index + 4 * (slice % 8)), 8, 4, 1'b1, 1'b1);
          end
        end
      join_none
    end
    wait fork;
    check_idle("random traffic");
    $display(
        "[%0d] random traffic: last pages waited %0d cycles for the descriptor RAM and %0d for a bank",
        cycle, split_page_first, split_chain_first);
    check(split_page_first > 0 && split_chain_first > 0,
          "no last page had its two writes granted in different cycles");
    check(ecc_seen.size() == 0, $sformatf("%0d ECC events without injection", ecc_seen.size()));
  endtask

  // Churn short chains so splices and chases meet on the same lists.
  // Run this after every never-used page is gone, so each allocation is a chase.
  // Stream 0 writes long chains. Its page takes drain the ready queue, which otherwise stays full,
  // so a list coming out of a splice finds room to start its chase on the next cycle.
  task automatic test_free_list_race(int rounds);
    int met_before;
    int chased_before;
    $display("[%0d] free-list race: 8 streams x %0d rounds, stream 0 with long chains", cycle,
             rounds);
    met_before = splice_met_chase;
    chased_before = chase_after_splice;
    take_rate = 100;
    write_gap = 0;
    for (int stream = 0; stream < 8; stream++) begin
      fork
        automatic int stream_index = stream;
        automatic int chain_limit = (stream == 0) ? 8 : 2;
        begin
          for (int round = 0; round < rounds; round++) begin
            run_slice(slot_t'(stream_index + 8 * (round % 4)), chain_limit, chain_limit, 1'b0,
                      1'b0);
          end
        end
      join_none
    end
    wait fork;
    check_idle("free-list race");
    $display("[%0d] free-list race: %0d splices met a chase, %0d chases followed a splice", cycle,
             splice_met_chase - met_before, chase_after_splice - chased_before);
    check(splice_met_chase > met_before, "no splice met a chase on its list");
    check(chase_after_splice > chased_before, "no chase followed a splice on one list");
  endtask

  // Write the held pages as chains of one slot, spread over the links
  task automatic write_race_slot(slot_t slot, ref page_t pages[$], output link_mask_t chain_mask,
                                 output page_t chain_pages[NumLinks][$]);
    int flushes;
    chain_mask = '0;
    for (int index = 0; index < pages.size(); index++) begin
      chain_pages[index%NumLinks].push_back(pages[index]);
    end
    pages.delete();
    for (int link = 0; link < NumLinks; link++) begin
      if (chain_pages[link].size() != 0) begin
        chain_mask[link] = 1'b1;
        build_chain(slot, link_t'(link), chain_pages[link]);
      end
    end
    flushes = flush_count[slot];
    queue_flush(slot);
    wait_flush(slot, flushes);
  endtask

  // Release a whole slot of short chains while pages are taken as fast as the lists can be
  // chased. Every list is then busy reading its head, so each splice has to claim a list
  // under chase and wait for that chase to end (review case DR-1).
  task automatic test_splice_chase_race(int rounds);
    page_t pages[$];
    int met_before;
    int locked_before;
    int met;
    int locked;
    $display("[%0d] splice and chase: %0d rounds of chain releases during allocation", cycle,
             rounds);
    check(u_dut.u_free.fresh_left == '0, $sformatf(
          "%0d never-used pages left, so allocation does not chase", u_dut.u_free.fresh_left));
    met_before = splice_met_chase;
    locked_before = splices_locked;
    take_rate = 100;
    write_gap = 0;
    wait_pages(NumLinks * RaceChainPages, pages);

    for (int round = 0; round < rounds; round++) begin
      page_t chain_pages[NumLinks][$];
      link_mask_t chain_mask;
      slot_t slot;
      int round_met;
      int round_locked;

      slot = slot_t'(20 + round % 4);
      write_race_slot(slot, pages, chain_mask, chain_pages);

      // Keep taking pages until every chain of the slot is spliced
      round_met = splice_met_chase;
      round_locked = splices_locked;
      take_demand = NumPages;
      release_slot(slot, chain_mask, '0, chain_pages);
      take_demand = 0;
      wait_cycles(2);
      while (taken_pages.size() != 0) pages.push_back(taken_pages.pop_front());
      $display("[%0d] splice and chase round %0d: %0d of %0d splices met a chase, %0d pages taken",
               cycle, round, splice_met_chase - round_met, splices_locked - round_locked,
               pages.size());
    end

    // Return the pages still held
    begin
      page_t chain_pages[NumLinks][$];
      link_mask_t chain_mask;
      write_race_slot(5'd24, pages, chain_mask, chain_pages);
      release_slot(5'd24, chain_mask, '0, chain_pages);
    end
    check_idle("splice and chase");

    met = splice_met_chase - met_before;
    locked = splices_locked - locked_before;
    $display("[%0d] splice and chase: %0d of %0d splices met a chase, at least %0d required",
             cycle, met, locked, RaceMinimumPerRound * rounds);
    check(met >= RaceMinimumPerRound * rounds, $sformatf(
          "only %0d splices met a chase on their list, expected at least %0d",
          met,
          RaceMinimumPerRound * rounds
          ));
  endtask

  // Four lanes and the write path on one bank
  task automatic test_bank_conflict();
    page_t pages[$];
    page_t bank_pages[$];
    page_t chain_pages[NumLinks][$];
    int flushes;
    int start_cycle;
    int reads_before[Lanes];
    $display("[%0d] bank conflict: four lanes and writes on bank 0", cycle);
    take_rate = 100;
    wait_pages(64, pages);
    foreach (pages[index]) begin
      if (pages[index][PageW-1:RowW] == '0) begin
        bank_pages.push_back(pages[index]);
      end
    end
    check(bank_pages.size() >= 8, $sformatf("only %0d pages in bank 0", bank_pages.size()));
    chain_pages[0] = pages;
    build_chain(5'd30, 5'd0, pages);
    flushes = flush_count[30];
    queue_flush(5'd30);
    wait_flush(5'd30, flushes);

    // Rewrite the chain with the same data while every lane reads bank 0
    lane_gap = 0;
    write_gap = 0;
    start_cycle = int'(cycle);
    for (int lane = 0; lane < Lanes; lane++) begin
      reads_before[lane] = lane_done_reads[lane];
      for (int round = 0; round < 8; round++) begin
        foreach (bank_pages[index]) begin
          queue_page_read(lane, 5'd30, bank_pages[index]);
        end
      end
    end
    for (int round = 0; round < 4; round++) begin
      foreach (pages[index]) begin
        wr_req_t wr;
        wr = '0;
        wr.kind = WR_PAGE;
        wr.page = pages[index];
        wr.data = page_data_m[pages[index]];
        wr.desc = page_desc_m[pages[index]];
        write_q.push_back(wr);
      end
    end
    wait_reads(5'd30);
    wait_writes_drained();
    for (int lane = 0; lane < Lanes; lane++) begin
      check(lane_done_reads[lane] - reads_before[lane] == 8 * bank_pages.size(), $sformatf(
            "lane %0d finished %0d reads", lane, lane_done_reads[lane] - reads_before[lane]));
    end
    $display("[%0d] bank conflict: %0d reads of bank 0 in %0d cycles", cycle,
             4 * 8 * bank_pages.size(), int'(cycle) - start_cycle);
    release_slot(5'd30, 24'h1, '0, chain_pages);
    lane_gap = 30;
    check_idle("bank conflict");
  endtask

  // Sustained page writes and reads
  task automatic test_throughput();
    page_t read_pages[$];
    page_t write_pages[$];
    page_t chain_pages[NumLinks][$];
    int flushes;
    int start_cycle;
    int write_cycles;
    int read_cycles;
    int reads;
    real write_rate;
    real read_rate;
    $display("[%0d] throughput: page writes and four lanes reading", cycle);
    take_rate = 100;
    wait_pages(64, read_pages);
    wait_pages(200, write_pages);
    chain_pages[0] = read_pages;
    chain_pages[1] = write_pages;
    build_chain(5'd31, 5'd0, read_pages);
    flushes = flush_count[31];
    queue_flush(5'd31);
    wait_flush(5'd31, flushes);

    lane_gap  = 0;
    write_gap = 0;
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int round = 0; round < 2; round++) begin
        foreach (read_pages[index]) begin
          queue_page_read(lane, 5'd31, read_pages[(index+16*lane)%read_pages.size()]);
        end
      end
    end
    reads = 4 * 2 * read_pages.size();
    start_cycle = int'(cycle);
    build_chain(5'd31, 5'd1, write_pages);
    fork
      begin
        wait_writes_drained();
        write_cycles = int'(cycle) - start_cycle;
      end
      begin
        wait_reads(5'd31);
        read_cycles = int'(cycle) - start_cycle;
      end
    join
    write_rate = real'(write_pages.size()) / real'(write_cycles);
    read_rate  = real'(reads) / real'(read_cycles);
    $display("[%0d] throughput: %0d page writes in %0d cycles (%0.2f per cycle)", cycle,
             write_pages.size(), write_cycles, write_rate);
    $display("[%0d] throughput: %0d page reads in %0d cycles (%0.2f per cycle)", cycle, reads,
             read_cycles, read_rate);
    check(write_rate >= MinRate, $sformatf("write rate %0.2f below %0.2f", write_rate, MinRate));
    check(read_rate >= MinRate, $sformatf("read rate %0.2f below %0.2f", read_rate, MinRate));
    flushes = flush_count[31];
    queue_flush(5'd31);
    wait_flush(5'd31, flushes);
    for (int lane = 0; lane < 2; lane++) begin
      queue_chain_read(lane, 5'd31, link_t'(lane));
    end
    wait_reads(5'd31);
    release_slot(5'd31, 24'h3, '0, chain_pages);
    lane_gap  = 30;
    write_gap = 20;
    check_idle("throughput");
  endtask

  // Stream one-page chains, each a single write that carries its descriptor. With no reads
  // competing for the banks or the descriptor RAM, both parts of each write are granted at once.
  task automatic test_last_page_rate();
    page_t pages[$];
    page_t chain_pages[NumLinks][$];
    int flushes;
    int start_cycle;
    int write_cycles;
    real write_rate;
    $display("[%0d] last pages: %0d one-page chains back to back", cycle, NumLinks);
    take_rate = 100;
    wait_pages(NumLinks, pages);
    lane_gap = 0;
    write_gap = 0;
    start_cycle = int'(cycle);
    for (int link = 0; link < NumLinks; link++) begin
      chain_pages[link].push_back(pages[link]);
      build_chain(5'd27, link_t'(link), chain_pages[link]);
    end
    wait_writes_drained();
    write_cycles = int'(cycle) - start_cycle;
    write_rate   = real'(NumLinks) / real'(write_cycles);
    $display("[%0d] last pages: %0d writes in %0d cycles (%0.2f per cycle)", cycle, NumLinks,
             write_cycles, write_rate);
    check(write_rate >= LastPageRate, $sformatf(
          "last page rate %0.2f below %0.2f", write_rate, LastPageRate));
    flushes = flush_count[27];
    queue_flush(5'd27);
    wait_flush(5'd27, flushes);
    for (int link = 0; link < NumLinks; link++) begin
      queue_chain_read(link % Lanes, 5'd27, link_t'(link));
      queue_page_read(link % Lanes, 5'd27, pages[link]);
    end
    wait_reads(5'd27);
    release_slot(5'd27, {NumLinks{1'b1}}, '0, chain_pages);
    lane_gap  = 30;
    write_gap = 20;
    check_idle("last pages");
  endtask

  // Every page out, back, and out again
  task automatic fill_and_release(string label, bit check_empty);
    page_t pages[$];
    page_t chain_pages[NumLinks][$];
    link_mask_t chain_mask;
    int per_link;
    int flushes;
    take_rate = 100;
    write_gap = 0;
    wait_pages(NumPages - held_count - lost_expected, pages);
    $display("[%0d] %s: took %0d pages", cycle, label, pages.size());
    if (check_empty) begin
      wait_quiet(label);
      check(bm_pa_page_valid == 2'b00, "ready queue not empty with every page out");
      check(int'(bm_mon_occupancy.free) == 0, $sformatf(
            "free %0d with every page out", bm_mon_occupancy.free));
      check(int'(bm_mon_occupancy.used) == NumPages - lost_expected, $sformatf(
            "used %0d with every page out", bm_mon_occupancy.used));
    end
    per_link   = (pages.size() + NumLinks - 1) / NumLinks;
    chain_mask = '0;
    for (int link = 0; link < NumLinks && pages.size() != 0; link++) begin
      repeat (per_link) begin
        if (pages.size() != 0) begin
          chain_pages[link].push_back(pages.pop_front());
        end
      end
      chain_mask[link] = 1'b1;
      build_chain(5'd9, link_t'(link), chain_pages[link]);
    end
    flushes = flush_count[9];
    queue_flush(5'd9);
    wait_flush(5'd9, flushes);
    release_slot(5'd9, chain_mask, '0, chain_pages);
    check_idle(label);
  endtask

  task automatic test_all_pages();
    $display("[%0d] all pages: allocate, release and reallocate %0d pages", cycle, NumPages);
    apply_reset();
    fill_and_release("first pass", 1'b1);
    fill_and_release("second pass", 1'b1);
  endtask

  // A chase that meets a bad descriptor abandons its list
  task automatic test_abandoned_list();
    page_t pages[$];
    page_t chain_pages[NumLinks][$];
    page_t extra[$];
    int flushes;
    int waited;
    bit found_corrected;
    bit found_uncorrectable;
    $display("[%0d] ECC: abandoned free list", cycle);
    apply_reset();
    take_rate = 100;
    write_gap = 0;
    wait_pages(20, pages);
    chain_pages[0] = pages;
    build_chain(5'd0, 5'd0, pages);
    flushes = flush_count[0];
    queue_flush(5'd0);
    wait_flush(5'd0, flushes);
    release_slot(5'd0, 24'h1, '0, chain_pages);
    wait_quiet("abandoned list spliced");

    // Break page 4 once and page 9 twice while they sit on the list
    flip_desc_bit(pages[4], 12);
    flip_desc_bit(pages[9], 3);
    flip_desc_bit(pages[9], 30);
    for (int index = 9; index < 20; index++) begin
      page_state[pages[index]] = PAGE_LOST;
    end
    lost_expected += 11;

    waited = 0;
    while (int'(bm_mon_occupancy.lost) != lost_expected && waited < 200) begin
      wait_pages(1, extra);
      waited++;
    end
    wait_ecc_events(2, "abandoned list");
    check(int'(bm_mon_occupancy.lost) == lost_expected, $sformatf(
          "lost %0d after the abandoned list, expected %0d", bm_mon_occupancy.lost, lost_expected));
    found_corrected = 1'b0;
    found_uncorrectable = 1'b0;
    foreach (ecc_seen[index]) begin
      if (ecc_seen[index].page == pages[4] && ecc_seen[index].corrected) begin
        found_corrected = 1'b1;
      end
      if (ecc_seen[index].page == pages[9] && ecc_seen[index].uncorrectable) begin
        found_uncorrectable = 1'b1;
      end
    end
    check(found_corrected, "no corrected event for the chased page");
    check(found_uncorrectable, "no uncorrectable event for the abandoned list");

    // None of the lost pages may come back
    wait_pages(300, extra);
    check_idle("abandoned list");
    check(ecc_seen.size() == 2, $sformatf("%0d ECC events, expected 2", ecc_seen.size()));
  endtask

  // Single and double errors in hit data and descriptors
  task automatic test_ecc_reads();
    page_t pages[$];
    page_t chain_pages[NumLinks][$];
    int flushes;
    ecc_event_t expected[$];
    $display("[%0d] ECC: errors in hit data and descriptors", cycle);
    ecc_seen.delete();
    wait_pages(3, pages);
    chain_pages[5] = pages;
    build_chain(5'd3, 5'd5, pages);
    flushes = flush_count[3];
    queue_flush(5'd3);
    wait_flush(5'd3, flushes);

    // Single data bit
    flip_data_bit(pages[0], 2, 17);
    queue_page_read(1, 5'd3, pages[0], '0, 1'b0, 1'b1);
    wait_reads(5'd3);
    expected.push_back('{corrected: 1'b1, uncorrectable: 1'b0, page: pages[0]});
    wait_ecc_events(expected.size(), "single data bit");

    // Double data bits in one codeword
    flip_data_bit(pages[1], 5, 3);
    flip_data_bit(pages[1], 5, 40);
    queue_page_read(2, 5'd3, pages[1], 8'b0010_0000);
    wait_reads(5'd3);
    expected.push_back('{corrected: 1'b0, uncorrectable: 1'b1, page: pages[1]});
    wait_ecc_events(expected.size(), "double data bits");

    // Single descriptor bit, then a check bit
    flip_desc_bit(pages[2], 4);
    queue_page_read(3, 5'd3, pages[2], '0, 1'b0, 1'b0, 1'b1);
    wait_reads(5'd3);
    expected.push_back('{corrected: 1'b1, uncorrectable: 1'b0, page: pages[2]});
    wait_ecc_events(expected.size(), "single descriptor bit");
    flip_desc_bit(pages[2], 4);
    flip_desc_bit(pages[2], 35);
    queue_page_read(0, 5'd3, pages[2], '0, 1'b0, 1'b0, 1'b1);
    wait_reads(5'd3);
    expected.push_back('{corrected: 1'b1, uncorrectable: 1'b0, page: pages[2]});
    wait_ecc_events(expected.size(), "descriptor check bit");

    // Double descriptor bits next to a corrected data word
    flip_desc_bit(pages[0], 1);
    flip_desc_bit(pages[0], 20);
    queue_page_read(0, 5'd3, pages[0], '0, 1'b1, 1'b1);
    queue_chain_read(0, 5'd3, 5'd5);
    wait_reads(5'd3);
    expected.push_back('{corrected: 1'b1, uncorrectable: 1'b1, page: pages[0]});
    wait_ecc_events(expected.size(), "double descriptor bits");

    foreach (expected[index]) begin
      if (index < ecc_seen.size()) begin
        check(ecc_seen[index] == expected[index], $sformatf(
              "ECC event %0d is %p, expected %p", index, ecc_seen[index], expected[index]));
      end
    end

    // The poisoned chain is lost for good
    release_slot(5'd3, 24'h20, 24'h20, chain_pages);
    check_idle("poisoned chain");
    check(ecc_seen.size() == expected.size(), $sformatf(
          "%0d ECC events, expected %0d", ecc_seen.size(), expected.size()));
    wait_pages(200, pages);
    check_idle("after the poisoned chain");
  endtask

  // Corrected errors on every bank at once, one event per read
  task automatic test_ecc_storm();
    page_t pages[$];
    page_t chain_pages[NumLinks][$];
    int flushes;
    int reads;
    int corrected;
    $display("[%0d] ECC: corrected errors on every bank from four lanes", cycle);
    ecc_seen.delete();
    take_rate = 100;
    write_gap = 0;
    wait_pages(32, pages);
    chain_pages[2] = pages;
    build_chain(5'd12, 5'd2, pages);
    flushes = flush_count[12];
    queue_flush(5'd12);
    wait_flush(5'd12, flushes);

    foreach (pages[index]) begin
      flip_data_bit(pages[index], index % CodewordsPerPage, index % 64);
    end
    lane_gap = 0;
    for (int lane = 0; lane < Lanes; lane++) begin
      foreach (pages[index]) begin
        queue_page_read(lane, 5'd12, pages[(index+8*lane)%pages.size()], '0, 1'b0, 1'b1);
      end
    end
    reads = Lanes * pages.size();
    wait_reads(5'd12);
    wait_ecc_events(reads, "ECC storm");
    corrected = 0;
    foreach (ecc_seen[index]) begin
      if (ecc_seen[index].corrected && !ecc_seen[index].uncorrectable) begin
        corrected++;
      end
    end
    $display("[%0d] ECC storm: %0d reads, %0d corrected events", cycle, reads, corrected);
    check(corrected == reads && ecc_seen.size() == reads, $sformatf(
          "%0d events (%0d corrected) for %0d reads", ecc_seen.size(), corrected, reads));
    lane_gap = 30;
    release_slot(5'd12, 24'h4, '0, chain_pages);
    check_idle("ECC storm");
    check(ecc_seen.size() == reads, $sformatf(
          "%0d ECC events after the storm, expected %0d", ecc_seen.size(), reads));
  endtask

  // Error event of a chain read, reported against the head page as decoded. An uncorrectable
  // word is not corrected, so its head is the stored head with the flips in it.
  function automatic ecc_event_t chain_event(slot_t slot, link_t link, bit uncorrectable,
                                             logic [ChainStoredW-1:0] flips);
    ecc_event_t  result;
    chain_desc_t read_back;
    read_back = chain_m[slot][link];
    if (uncorrectable) begin
      read_back = read_back ^ chain_desc_t'(flips[ChainDescW-1:0]);
    end
    result = '0;
    result.corrected = !uncorrectable;
    result.uncorrectable = uncorrectable;
    result.page = read_back.head;
    return result;
  endfunction

  // Read one chain with the given stored bits flipped, then repair it
  task automatic read_damaged_chain(int lane, slot_t slot, link_t link,
                                    logic [ChainStoredW-1:0] flips, bit uncorrectable,
                                    ref ecc_event_t expected[$]);
    for (int index = 0; index < ChainStoredW; index++) begin
      if (flips[index]) begin
        flip_chain_bit(slot, link, index);
      end
    end
    queue_chain_read(lane, slot, link, uncorrectable, !uncorrectable);
    wait_reads(slot);
    expected.push_back(chain_event(slot, link, uncorrectable, flips));
    wait_ecc_events(expected.size(), $sformatf("chain flips %h", flips));
    for (int index = 0; index < ChainStoredW; index++) begin
      if (flips[index]) begin
        flip_chain_bit(slot, link, index);
      end
    end
  endtask

  // Single, double and aliased triple errors in chain descriptors, seen by lanes and by the
  // release engine
  task automatic test_chain_ecc();
    localparam slot_t Slot = 5'd9;
    page_t pages[$];
    page_t extra[$];
    page_t chain_pages[NumLinks][$];
    ecc_event_t expected[$];
    logic [ChainStoredW-1:0] flips;
    logic [ChainCheckW-1:0] pad_column;
    logic [ChainCheckW-1:0] columns[ChainDescW];
    int flushes;
    int first_seen;
    bit found;
    $display("[%0d] ECC: errors in chain descriptors", cycle);
    ecc_seen.delete();
    take_rate = 100;
    write_gap = 0;

    // Three chains of one slot
    wait_pages(6, pages);
    repeat (2) chain_pages[2].push_back(pages.pop_front());
    repeat (3) chain_pages[7].push_back(pages.pop_front());
    chain_pages[11].push_back(pages.pop_front());
    foreach (chain_pages[link]) begin
      if (chain_pages[link].size() != 0) begin
        build_chain(Slot, link_t'(link), chain_pages[link]);
      end
    end
    flushes = flush_count[Slot];
    queue_flush(Slot);
    wait_flush(Slot, flushes);

    // Every stored bit alone is corrected
    for (int index = 0; index < ChainStoredW; index++) begin
      read_damaged_chain(index % Lanes, Slot, 5'd2, ChainStoredW'(1) << index, 1'b0, expected);
    end
    $display("[%0d] chain ECC: %0d single-bit reads corrected", cycle, ChainStoredW);

    // Pairs in the descriptor, across it and the check bits, and in the check bits
    read_damaged_chain(0, Slot, 5'd7, (ChainStoredW'(1) << 0) | (ChainStoredW'(1) << 1), 1'b1,
                       expected);
    read_damaged_chain(1, Slot, 5'd7, (ChainStoredW'(1) << 41) | (ChainStoredW'(1) << 53), 1'b1,
                       expected);
    read_damaged_chain(2, Slot, 5'd7, (ChainStoredW'(1) << 20) | (ChainStoredW'(1) << 58), 1'b1,
                       expected);
    read_damaged_chain(3, Slot, 5'd7, (ChainStoredW'(1) << 54) | (ChainStoredW'(1) << 61), 1'b1,
                       expected);
    for (int round = 0; round < 8; round++) begin
      int first;
      int second;
      first  = $urandom % ChainStoredW;
      second = (first + 1 + $urandom % (ChainStoredW - 1)) % ChainStoredW;
      read_damaged_chain(round % Lanes, Slot, 5'd7,
                         (ChainStoredW'(1) << first) | (ChainStoredW'(1) << second), 1'b1,
                         expected);
    end
    $display("[%0d] chain ECC: 12 double-bit reads uncorrectable", cycle);

    // Three flips whose syndrome names a padding bit of the shortened code
    code_column(ChainDescW, pad_column);
    for (int index = 0; index < ChainDescW; index++) begin
      code_column(index, columns[index]);
    end
    found = 1'b0;
    for (int first = 0; first < ChainDescW && !found; first++) begin
      for (int second = first + 1; second < ChainDescW && !found; second++) begin
        logic [ChainCheckW-1:0] rest;
        rest = pad_column ^ columns[first] ^ columns[second];
        if ($onehot(rest)) begin
          found = 1'b1;
          flips = (ChainStoredW'(1) << first) | (ChainStoredW'(1) << second) |
              (ChainStoredW'(rest) << ChainDescW);
        end
      end
    end
    check(found, "no three flips alias a padding bit");
    if (found) begin
      read_damaged_chain(1, Slot, 5'd11, flips, 1'b1, expected);
      $display("[%0d] chain ECC: flips %h alias a padding bit and read uncorrectable", cycle,
               flips);
    end

    // The release engine corrects link 11 and strands links 2 and 7. The lane that read link 2
    // poisoned it, and nothing read link 7 before its release.
    flip_chain_bit(Slot, 5'd11, 30);
    flip_chain_bit(Slot, 5'd2, 3);
    flip_chain_bit(Slot, 5'd2, 45);
    flip_chain_bit(Slot, 5'd7, 14);
    flip_chain_bit(Slot, 5'd7, 60);
    queue_chain_read(0, Slot, 5'd2, 1'b1, 1'b0);
    wait_reads(Slot);
    expected.push_back(chain_event(
                       Slot, 5'd2, 1'b1, (ChainStoredW'(1) << 3) | (ChainStoredW'(1) << 45)));
    wait_ecc_events(expected.size(), "chain read before release");
    first_seen = ecc_seen.size();
    release_slot(Slot, 24'h00_0884, 24'h00_0004, chain_pages, 24'h00_0084);
    expected.push_back(chain_event(
                       Slot, 5'd2, 1'b1, (ChainStoredW'(1) << 3) | (ChainStoredW'(1) << 45)));
    expected.push_back(chain_event(
                       Slot, 5'd7, 1'b1, (ChainStoredW'(1) << 14) | (ChainStoredW'(1) << 60)));
    expected.push_back(chain_event(Slot, 5'd11, 1'b0, ChainStoredW'(1) << 30));
    wait_ecc_events(expected.size(), "release reads");
    check(ecc_seen.size() - first_seen == 3, $sformatf(
          "%0d ECC events from the release, expected 3", ecc_seen.size() - first_seen));
    check_idle("stranded chains");

    foreach (expected[index]) begin
      if (index < ecc_seen.size()) begin
        check(ecc_seen[index] == expected[index], $sformatf(
              "chain ECC event %0d is %p, expected %p", index, ecc_seen[index], expected[index]));
      end
    end

    // The stranded pages never come back
    wait_pages(300, extra);
    check_idle("after the stranded chains");
    check(ecc_seen.size() == expected.size(), $sformatf(
          "%0d chain ECC events, expected %0d", ecc_seen.size(), expected.size()));
  endtask

  // Take a few pages, optionally wait for a chase to refill the ready queue, then restart the
  // free pages and the model with them
  task automatic restart_free_pages(bit during_chase);
    int waited;
    take_demand += 8;
    waited = 0;
    while (take_demand > 0 || (during_chase && u_dut.u_free.chases_open == '0)) begin
      @(negedge clk);
      waited++;
      if (waited > WaitLimit) begin
        $fatal(1, "no chase started after taking pages");
      end
    end
    cfg_bm_restart = 1'b1;
    @(negedge clk);
    cfg_bm_restart = 1'b0;
    for (int page = 0; page < NumPages; page++) begin
      page_state[page] = PAGE_POOL;
    end
    held_count = 0;
    lost_expected = 0;
    taken_pages.delete();
    check_idle(during_chase ? "after a restart during chases" : "after the restart");
  endtask

  // Pages stranded by an uncorrectable chain descriptor, and pages lost with an abandoned list,
  // come back at a restart, which hands every page out fresh again
  task automatic test_restart();
    localparam slot_t Slot = 5'd21;
    page_t pages[$];
    page_t chain_pages[NumLinks][$];
    int flushes;
    int stranded;
    $display("[%0d] restart with stranded and lost pages", cycle);
    take_rate = 100;
    write_gap = 0;

    // Strand a three-page chain at its release
    ecc_seen.delete();
    wait_pages(3, pages);
    chain_pages[4] = pages;
    build_chain(Slot, 5'd4, pages);
    flushes = flush_count[Slot];
    queue_flush(Slot);
    wait_flush(Slot, flushes);
    flip_chain_bit(Slot, 5'd4, 6);
    flip_chain_bit(Slot, 5'd4, 33);
    release_slot(Slot, 24'h00_0010, '0, chain_pages, 24'h00_0010);
    wait_ecc_events(1, "stranded chain");
    check_idle("before the restart");
    stranded = held_count;
    check(stranded >= 3 && lost_expected > 0, $sformatf(
          "%0d pages stranded and %0d lost before the restart, expected some of each",
          stranded,
          lost_expected
          ));

    // Restart with pages stranded and lost
    restart_free_pages(1'b0);
    check(int'(bm_mon_occupancy.used) == ReadyQueueDepth && int'(bm_mon_occupancy.lost) == 0,
          $sformatf(
          "used %0d and lost %0d after the restart", bm_mon_occupancy.used, bm_mon_occupancy.lost));

    // Every page can be taken once and released again, which leaves no never-used page
    fill_and_release("all pages after the restart", 1'b1);

    // Restart while chases refill the ready queue from the lists, which must finish first
    restart_free_pages(1'b1);
    fill_and_release("all pages after a restart during chases", 1'b1);
    check(ecc_seen.size() == 1, $sformatf("%0d ECC events, expected 1", ecc_seen.size()));
  endtask

  // Core reset in the middle of traffic
  task automatic test_reset_in_traffic();
    wr_req_t flush;
    lane_op_t op;
    int flushes;
    $display("[%0d] reset in the middle of traffic", cycle);
    take_rate = 100;
    write_gap = 0;
    lane_gap  = 0;
    take_demand += 400;
    for (int index = 0; index < 40; index++) begin
      wr_req_t wr;
      wr = '0;
      wr.kind = WR_FLUSH;
      wr.slot = slot_t'(index);
      write_q.push_back(wr);
    end
    wait_cycles(25);
    #3 rst_n = 1'b0;
    reset_model();
    wait_cycles(3);
    check(
        bm_mon_occupancy.used == '0 && bm_mon_occupancy.free == page_count_t'(NumPages) &&
              bm_mon_occupancy.lost == '0,
        "occupancy not cleared by reset");
    check(
        bm_pa_page_valid == 2'b00 && !bm_st_flush_valid && !bm_st_rel_done_valid &&
              bm_fmt_rsp_valid == '0,
        "outputs active in reset");

    // Present a flush and a chain read in the first cycle after reset
    flush = '0;
    flush.kind = WR_FLUSH;
    flush.slot = 5'd7;
    write_q.push_back(flush);
    flushes = flush_count[7];
    op = '0;
    op.req.kind = RD_CHAIN;
    op.req.slot = 5'd3;
    op.req.link = 5'd5;
    op.chain = chain_m[3][5];
    op.owner = 5'd0;
    reads_pending[0] = 1;
    lane_q[0].push_back(op);
    @(posedge clk);
    #1 rst_n = 1'b1;

    // Check for no transfer while the unit's reset stages are still clearing
    repeat (ResetStages) begin
      @(posedge clk);
      check(!bm_pa_wr_ready && !bm_st_rel_ready && bm_fmt_req_ready == '0,
            "a port ready while the unit is in reset");
    end
    @(posedge clk);
    check(pa_bm_wr_valid && bm_pa_wr_ready, "write not accepted in the first cycle after reset");
    check(fmt_bm_req_valid[0] && bm_fmt_req_ready[0],
          "lane read not accepted in the first cycle after reset");
    wait_flush(5'd7, flushes);
    wait_reads(5'd0);
    lane_gap = 30;
    check_idle("after reset");
  endtask

  initial begin
    string test_name;
    if (!$value$plusargs("TEST_NAME=%s", test_name)) begin
      test_name = "tb_buffer_mgr";
    end
    $display("%s: starting", test_name);
    errors = 0;
    checks = 0;
    cycle = 0;
    read_latency_min = longint'(1) << 40;
    read_latency_max = 0;
    poke_go = 1'b0;
    chain_poke_go = 1'b0;
    code_probe_data = '0;
    take_rate = 70;
    write_gap = 20;
    lane_gap = 30;
    pa_bm_page_take = '0;
    cfg_bm_restart = 1'b0;
    pa_bm_wr_valid = 1'b0;
    pa_bm_wr = '0;
    st_bm_rel_valid = 1'b0;
    st_bm_rel = '0;
    fmt_bm_req_valid = '0;
    fmt_bm_req = '0;
    rst_n = 1'b0;
    reset_model();
    wait_cycles(5);
    rst_n = 1'b1;
    wait_cycles(5);

    test_random(24);
    test_bank_conflict();
    test_throughput();
    test_last_page_rate();
    test_all_pages();
    test_free_list_race(40);
    test_splice_chase_race(16);
    test_abandoned_list();
    test_ecc_reads();
    test_ecc_storm();
    test_chain_ecc();
    test_restart();
    test_reset_in_traffic();
    test_random(6);

    // Check the fewest cycles from a lane read's transfer to its response
    $display("[%0d] lane reads took %0d to %0d cycles", cycle, read_latency_min, read_latency_max);
    check(
        read_latency_min == longint'(BmReadLatency), $sformatf(
        "fewest cycles from transfer to response %0d, expected %0d", read_latency_min, BmReadLatency
        ));

    $display("tb_buffer_mgr: %0d checks, %0d errors, %0d cycles", checks, errors, cycle);
    if (errors == 0 && checks > 0 && bw_sva_pkg::failures == 0) begin
      $display("TEST PASSED: %s", test_name);
    end else begin
      $fatal(1, "tb_buffer_mgr failed with %0d errors", errors);
    end
    $finish;
  end

  // Stop a run that hangs
  initial begin
    #50ms;
    $fatal(1, "tb_buffer_mgr: simulation time limit reached");
  end

endmodule
