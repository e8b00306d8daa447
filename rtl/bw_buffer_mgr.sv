// Page buffer manager

module bw_buffer_mgr
  import bw_pkg::*;
(

    input logic clk,
    input logic rst_n,

    // Ready queue
    output logic  [1:0] bm_pa_page_valid,
    output page_t [1:0] bm_pa_page,
    input  logic  [1:0] pa_bm_page_take,

    // Ordered write path
    input logic pa_bm_wr_valid,
    input wr_req_t pa_bm_wr,
    output logic bm_pa_wr_ready,

    // Flush completion and release
    output logic bm_st_flush_valid,
    output slot_t bm_st_flush_slot,
    input logic st_bm_rel_valid,
    input release_req_t st_bm_rel,
    output logic bm_st_rel_ready,
    output logic bm_st_rel_done_valid,
    output slot_t bm_st_rel_done_slot,

    // Restart at run start
    input logic cfg_bm_restart,

    // Chain-final reports
    output logic bm_chain_final_valid,
    output chain_final_t bm_chain_final,

    // Lane reads
    input logic [NumUplinks-1:0] fmt_bm_req_valid,
    input rd_req_t [NumUplinks-1:0] fmt_bm_req,
    output logic [NumUplinks-1:0] bm_fmt_req_ready,
    output logic [NumUplinks-1:0] bm_fmt_rsp_valid,
    output rd_rsp_t [NumUplinks-1:0] bm_fmt_rsp,

    // Occupancy and errors
    output occupancy_t bm_mon_occupancy,
    output ecc_event_t bm_mon_ecc
);

  logic root_rst_n;
  logic local_rst_n;
  logic [NumBanks-1:0] bank_rst_n;

  // Register the core reset once at the root, then once more in every region. The regional
  // stages are placed inside their regions, so no reset net crosses the macro field within a
  // cycle, and the unit still leaves reset after ResetStages edges.
  bw_reset_stage #(
      .STAGES(1)
  ) u_reset_root (
      .clk(clk),
      .rst_n(rst_n),
      .rst_stage_n(root_rst_n)
  );

  bw_reset_stage #(
      .STAGES(1)
  ) u_reset_core (
      .clk(clk),
      .rst_n(root_rst_n),
      .rst_stage_n(local_rst_n)
  );

  localparam int unsigned NumLists = 4;
  localparam int unsigned ListW = $clog2(NumLists);
  localparam int unsigned CodewordsPerPage = HitsPerPage / 2;
  localparam int unsigned DataCodewordW = 72;
  localparam int unsigned RowDataW = CodewordsPerPage * DataCodewordW;
  localparam int unsigned DescCodewordW = 39;
  localparam int unsigned ChainEntries = NumSlots * NumLinks;
  localparam int unsigned ChainAddrW = $clog2(ChainEntries);
  localparam int unsigned ReadsInFlight = 4;
  localparam int unsigned EccDepth = 8;
  localparam int unsigned EccCountW = $clog2(EccDepth + 1);
  localparam int unsigned EccSourceChain = NumBanks;
  localparam int unsigned EccSources = NumBanks + 1;

  // Bank clients, in arbiter order
  localparam int unsigned BankClientWrite = 0;
  localparam int unsigned BankClientLane = 1;
  localparam int unsigned BankClientChase = BankClientLane + NumUplinks;
  localparam int unsigned BankClientSplice = BankClientChase + NumLists;
  localparam int unsigned BankClients = BankClientSplice + 1;

  typedef struct packed {
    wr_kind_e kind;
    page_t page;
    logic [RowDataW-1:0] data;
    logic [DescCodewordW-1:0] desc;
    logic [ChainAddrW-1:0] chain_addr;
    chain_desc_t chain;
    slot_t slot;
    link_t link;
  } wr_entry_t;

  typedef struct packed {
    wr_kind_e kind;
    page_t page;
    logic [DescCodewordW-1:0] desc;
    logic [ChainAddrW-1:0] chain_addr;
    chain_desc_t chain;
    slot_t slot;
    link_t link;
  } wr_head_t;

  // Write path
  logic wr_in_valid;
  wr_req_t wr_in;
  wr_req_t [1:0] wr_in_entries;
  logic wr_in_index;
  logic [1:0][RowDataW-1:0] wr_in_encoded;
  logic [1:0][DescCodewordW-1:0] wr_in_desc_encoded;
  logic [1:0][ChainAddrW-1:0] wr_in_chain_addr;
  logic wr_in_take;
  wr_entry_t wr_entry_in;
  wr_head_t wr_head_q;
  logic wr_head_loaded_q;
  logic [RowDataW-1:0] wr_data_in_q;
  logic [RowDataW-1:0] wr_data_held_q;
  logic [RowDataW-1:0] wr_head_data;
  logic wr_head_valid_q;
  logic wr_head_page_done_q;
  logic wr_head_chain_done_q;
  logic wr_head_pop;
  logic wr_head_page;
  logic wr_head_chain;
  logic wr_page_req;
  logic wr_chain_req;
  logic wr_page_finished;
  logic wr_chain_finished;
  logic wr_flush;
  logic wr_page_grant;
  logic wr_chain_grant;
  logic wr_land;
  logic wr_chain_land;
  logic flush_valid_q;
  logic chain_final_valid_q;

  // Lane requests
  logic [NumUplinks-1:0] lane_in_valid;
  rd_req_t [NumUplinks-1:0] lane_in;
  rd_req_t [NumUplinks-1:0][1:0] lane_entries;
  logic [NumUplinks-1:0] lane_index;
  logic [NumUplinks-1:0][1:0][ChainAddrW-1:0] lane_entry_chain_addr;
  logic [NumUplinks-1:0] lane_page_req;
  logic [NumUplinks-1:0] lane_chain_req;
  logic [NumUplinks-1:0][ChainAddrW-1:0] lane_chain_addr;
  logic [NumUplinks-1:0] lane_page_grant;
  logic [NumUplinks-1:0] lane_chain_grant;

  // Free lists and release
  logic restart_q;
  logic rel_in_valid;
  release_req_t rel_in;
  logic rel_in_take;
  logic [NumLists-1:0] chase_req_valid;
  page_t [NumLists-1:0] chase_req_page;
  logic [NumLists-1:0] chase_req_grant;
  logic [NumBanks-1:0] chase_rsp_valid;
  logic [NumBanks-1:0][ListW-1:0] chase_rsp_list;
  page_desc_t [NumBanks-1:0] chase_rsp_desc;
  logic [NumBanks-1:0] chase_rsp_uncorrectable;
  logic splice_req_valid;
  page_t splice_req_page;
  logic [DescCodewordW-1:0] splice_req_desc;
  logic splice_req_grant;
  logic rel_chain_req_valid;
  logic [ChainAddrW-1:0] rel_chain_req_addr;
  logic rel_chain_req_poisoned;
  logic chain_rel_req_grant;
  logic chain_rel_rsp_valid;
  logic chain_rel_rsp_uncorrectable;
  logic rel_free_valid;
  page_t rel_free_head;
  page_t rel_free_tail;
  logic [ChainPagesW-1:0] rel_free_pages;
  logic rel_free_poisoned;
  logic free_rel_ready;

  // Page banks
  logic [NumBanks-1:0][BankClients-1:0] bank_req;
  logic [NumBanks-1:0][BankClients-1:0] bank_grant;
  logic [NumBanks-1:0] bank_read_valid_s5;
  logic [NumBanks-1:0] bank_read_chase_s5;
  logic [NumBanks-1:0][1:0] bank_read_index_s5;
  logic [NumBanks-1:0][NumUplinks-1:0] bank_read_lanes_s5;
  page_t [NumBanks-1:0] bank_read_page_s5;
  page_data_t [NumBanks-1:0] bank_read_data_s5;
  page_desc_t [NumBanks-1:0] bank_read_desc_s5;
  logic [NumBanks-1:0][CodewordsPerPage-1:0] bank_data_uncorrectable_s5;
  logic [NumBanks-1:0] bank_data_corrected_s5;
  logic [NumBanks-1:0] bank_desc_uncorrectable_s5;
  logic [NumBanks-1:0] bank_desc_corrected_s5;

  // Chain descriptor RAM
  logic chain_rsp_valid_s5;
  logic chain_rsp_release_s5;
  logic [NumUplinks-1:0] chain_rsp_lanes_s5;
  logic chain_rsp_poisoned_s5;
  chain_desc_t chain_rsp_desc_s5;
  logic chain_rsp_corrected_s5;
  logic chain_rsp_uncorrectable_s5;

  // Lane responses
  logic [NumUplinks-1:0] rsp_valid_q;
  rd_rsp_t [NumUplinks-1:0] rsp_q;

  // Error event queues
  logic [EccSources-1:0] ecc_push;
  logic [EccSources-1:0] ecc_in_ready;
  logic [EccSources-1:0][EccCountW-1:0] ecc_count;
  logic [EccSources-1:0] ecc_room;
  ecc_event_t [EccSources-1:0] ecc_in;
  ecc_event_t [EccSources-1:0] ecc_out;
  logic [EccSources-1:0] ecc_valid;
  logic [EccSources-1:0] ecc_grant;
  ecc_event_t ecc_q;

  // Register the write path on entry
  bw_buffer_mgr_input #(
      .WIDTH($bits(wr_req_t))
  ) u_wr_input (
      .clk        (clk),
      .rst_n      (local_rst_n),
      .ready_rst_n(root_rst_n),
      .in_valid   (pa_bm_wr_valid),
      .in_data    (pa_bm_wr),
      .in_ready   (bm_pa_wr_ready),
      .out_valid  (wr_in_valid),
      .out_data   (),
      .out_ready  (wr_in_take),
      .out_entries(wr_in_entries),
      .out_index  (wr_in_index)
  );

  assign wr_in = wr_in_entries[wr_in_index];

  // Encode both entries and form their chain addresses, then select. The read pointer drives
  // every bit of the select, and its buffer tree then runs beside the encoders instead of ahead
  // of them.
  for (genvar entry = 0; entry < 2; entry++) begin : g_entry_enc
    for (genvar codeword = 0; codeword < CodewordsPerPage; codeword++) begin : g_codeword
      bw_secded64_enc u_enc (
          .data_in     (wr_in_entries[entry].data[codeword*64+:64]),
          .codeword_out(wr_in_encoded[entry][codeword*DataCodewordW+:DataCodewordW])
      );
    end

    bw_secded32_enc u_desc_enc (
        .data_in     (wr_in_entries[entry].desc),
        .codeword_out(wr_in_desc_encoded[entry])
    );

    assign wr_in_chain_addr[entry] = ChainAddrW'({wr_in_entries[entry].slot, 4'b0}) +
        ChainAddrW'({wr_in_entries[entry].slot, 3'b0}) + ChainAddrW'(wr_in_entries[entry].link);
  end

  assign wr_entry_in.data = wr_in_encoded[wr_in_index];
  assign wr_entry_in.desc = wr_in_desc_encoded[wr_in_index];
  assign wr_entry_in.kind = wr_in.kind;
  assign wr_entry_in.page = wr_in.page;
  assign wr_entry_in.chain_addr = wr_in_chain_addr[wr_in_index];
  assign wr_entry_in.chain = wr_in.chain;
  assign wr_entry_in.slot = wr_in.slot;
  assign wr_entry_in.link = wr_in.link;

  // Load the write path head
  assign wr_in_take = wr_head_pop || !wr_head_valid_q;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      wr_head_valid_q <= 1'b0;
      wr_head_page_done_q <= 1'b0;
      wr_head_chain_done_q <= 1'b0;
    end else if (wr_in_take) begin
      wr_head_valid_q <= wr_in_valid;
      wr_head_page_done_q <= 1'b0;
      wr_head_chain_done_q <= 1'b0;
    end else begin
      wr_head_page_done_q  <= wr_head_page_done_q || wr_page_grant;
      wr_head_chain_done_q <= wr_head_chain_done_q || wr_chain_grant;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_in_take && wr_in_valid) begin
      wr_head_q <= '{
        kind: wr_entry_in.kind,
        page: wr_entry_in.page,
        desc: wr_entry_in.desc,
        chain_addr: wr_entry_in.chain_addr,
        chain: wr_entry_in.chain,
        slot: wr_entry_in.slot,
        link: wr_entry_in.link
      };
    end
  end

  // Keep the head's page data as the last input and the last head, both loaded every cycle, and
  // pick by a registered load flag. The load depends on the late bank grants, and as an enable it
  // would reach every data flop.
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      wr_head_loaded_q <= 1'b0;
    end else begin
      wr_head_loaded_q <= wr_in_take && wr_in_valid;
    end
  end

  always_ff @(posedge clk) begin
    wr_data_in_q <= wr_entry_in.data;
    wr_data_held_q <= wr_head_data;
  end

  assign wr_head_data = wr_head_loaded_q ? wr_data_in_q : wr_data_held_q;

  // Retire the write path head in order, once each of its RAM parts has been granted. The two
  // parts of a last page may be granted in different cycles, and a part already granted does
  // not ask again.
  assign wr_head_page = wr_head_q.kind == WR_PAGE || wr_head_q.kind == WR_LAST;
  assign wr_head_chain = wr_head_q.kind == WR_LAST;
  assign wr_page_req = wr_head_valid_q && wr_head_page && !wr_head_page_done_q;
  assign wr_chain_req = wr_head_valid_q && wr_head_chain && !wr_head_chain_done_q;
  assign wr_flush = wr_head_valid_q && wr_head_q.kind == WR_FLUSH;
  assign wr_page_finished = !wr_head_page || wr_head_page_done_q || wr_page_grant;
  assign wr_chain_finished = !wr_head_chain || wr_head_chain_done_q || wr_chain_grant;
  assign wr_land = wr_head_valid_q && wr_head_page && wr_page_finished && wr_chain_finished;
  assign wr_head_pop = wr_head_valid_q && wr_page_finished && wr_chain_finished;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      flush_valid_q <= 1'b0;
    end else begin
      flush_valid_q <= wr_flush;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_flush) begin
      bm_st_flush_slot <= wr_head_q.slot;
    end
  end

  assign bm_st_flush_valid = flush_valid_q;

  // Report a chain final once its entry retires. The path retires in order, so every page of
  // the chain reached its bank before.
  assign wr_chain_land = wr_land && wr_head_chain;

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      chain_final_valid_q <= 1'b0;
    end else begin
      chain_final_valid_q <= wr_chain_land;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_chain_land) begin
      bm_chain_final.slot <= wr_head_q.slot;
      bm_chain_final.link <= wr_head_q.link;
    end
  end

  assign bm_chain_final_valid = chain_final_valid_q;

  // Register lane requests on entry and sort them by target
  for (genvar lane = 0; lane < NumUplinks; lane++) begin : g_lane_req
    bw_buffer_mgr_input #(
        .WIDTH($bits(rd_req_t))
    ) u_input (
        .clk        (clk),
        .rst_n      (local_rst_n),
        .ready_rst_n(root_rst_n),
        .in_valid   (fmt_bm_req_valid[lane]),
        .in_data    (fmt_bm_req[lane]),
        .in_ready   (bm_fmt_req_ready[lane]),
        .out_valid  (lane_in_valid[lane]),
        .out_data   (lane_in[lane]),
        .out_ready  (lane_page_grant[lane] || lane_chain_grant[lane]),
        .out_entries(lane_entries[lane]),
        .out_index  (lane_index[lane])
    );

    assign lane_page_req[lane]  = lane_in_valid[lane] && lane_in[lane].kind == RD_PAGE;
    assign lane_chain_req[lane] = lane_in_valid[lane] && lane_in[lane].kind == RD_CHAIN;

    // Form the chain address of both entries and select it, so the add does not wait for the
    // read pointer's fan-out
    for (genvar entry = 0; entry < 2; entry++) begin : g_entry_addr
      assign lane_entry_chain_addr[lane][entry] =
          ChainAddrW'({lane_entries[lane][entry].slot, 4'b0}) +
          ChainAddrW'({lane_entries[lane][entry].slot, 3'b0}) +
          ChainAddrW'(lane_entries[lane][entry].link);
    end

    assign lane_chain_addr[lane] = lane_entry_chain_addr[lane][lane_index[lane]];
  end

  // Arbitrate and access each bank
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    logic access_en_s1;
    logic access_desc_we_s1;
    logic [RowW-1:0] access_row_s1;
    logic [DescCodewordW-1:0] access_desc_s1;
    logic tag_valid_s1;
    logic tag_chase_s1;
    logic [1:0] tag_index_s1;
    page_t tag_page_s1;

    // Reset the bank region from its own stage
    bw_reset_stage #(
        .STAGES(1)
    ) u_reset_bank (
        .clk(clk),
        .rst_n(root_rst_n),
        .rst_stage_n(bank_rst_n[bank])
    );

    always_comb begin
      bank_req[bank] = '0;
      bank_req[bank][BankClientWrite] = wr_page_req && wr_head_q.page[PageW-1:RowW] == BankW'(bank);
      for (int lane = 0; lane < NumUplinks; lane++) begin
        bank_req[bank][BankClientLane+lane] = lane_page_req[lane] && ecc_room[bank] &&
            lane_in[lane].page[PageW-1:RowW] == BankW'(bank);
      end
      for (int list = 0; list < NumLists; list++) begin
        bank_req[bank][BankClientChase+list] = chase_req_valid[list] && ecc_room[bank] &&
            chase_req_page[list][PageW-1:RowW] == BankW'(bank);
      end
      bank_req[bank][BankClientSplice] = splice_req_valid &&
          splice_req_page[PageW-1:RowW] == BankW'(bank);
    end

    bw_buffer_mgr_arb #(
        .N(BankClients)
    ) u_arb (
        .clk  (clk),
        .rst_n(bank_rst_n[bank]),
        .req  (bank_req[bank]),
        .grant(bank_grant[bank])
    );

    // Select granted address and tag
    always_comb begin
      access_row_s1 = '0;
      tag_index_s1  = '0;
      tag_page_s1   = '0;
      if (bank_grant[bank][BankClientWrite]) begin
        access_row_s1 = wr_head_q.page[RowW-1:0];
      end
      for (int lane = 0; lane < NumUplinks; lane++) begin
        if (bank_grant[bank][BankClientLane+lane]) begin
          access_row_s1 = lane_in[lane].page[RowW-1:0];
          tag_index_s1  = 2'(lane);
          tag_page_s1   = lane_in[lane].page;
        end
      end
      for (int list = 0; list < NumLists; list++) begin
        if (bank_grant[bank][BankClientChase+list]) begin
          access_row_s1 = chase_req_page[list][RowW-1:0];
          tag_index_s1  = 2'(list);
          tag_page_s1   = chase_req_page[list];
        end
      end
      if (bank_grant[bank][BankClientSplice]) begin
        access_row_s1 = splice_req_page[RowW-1:0];
      end
    end

    assign access_en_s1 = bank_grant[bank] != '0;
    assign access_desc_we_s1 = bank_grant[bank][BankClientWrite] ||
        bank_grant[bank][BankClientSplice];
    assign access_desc_s1 = bank_grant[bank][BankClientSplice] ? splice_req_desc : wr_head_q.desc;
    assign tag_valid_s1 = bank_grant[bank][BankClientSplice-1:BankClientLane] != '0;
    assign tag_chase_s1 = bank_grant[bank][BankClientSplice-1:BankClientChase] != '0;

    bw_buffer_mgr_bank u_bank (
        .clk                       (clk),
        .rst_n                     (bank_rst_n[bank]),
        .access_en_s1              (access_en_s1),
        .access_data_we_s1         (bank_grant[bank][BankClientWrite]),
        .access_data_load_s1       (bank_req[bank][BankClientWrite]),
        .access_desc_we_s1         (access_desc_we_s1),
        .access_row_s1             (access_row_s1),
        .access_data_s1            (wr_head_data),
        .access_desc_s1            (access_desc_s1),
        .tag_valid_s1              (tag_valid_s1),
        .tag_chase_s1              (tag_chase_s1),
        .tag_index_s1              (tag_index_s1),
        .tag_page_s1               (tag_page_s1),
        .read_valid_s5             (bank_read_valid_s5[bank]),
        .read_chase_s5             (bank_read_chase_s5[bank]),
        .read_index_s5             (bank_read_index_s5[bank]),
        .read_lanes_s5             (bank_read_lanes_s5[bank]),
        .read_page_s5              (bank_read_page_s5[bank]),
        .read_data_s5              (bank_read_data_s5[bank]),
        .read_desc_s5              (bank_read_desc_s5[bank]),
        .read_data_uncorrectable_s5(bank_data_uncorrectable_s5[bank]),
        .read_data_corrected_s5    (bank_data_corrected_s5[bank]),
        .read_desc_uncorrectable_s5(bank_desc_uncorrectable_s5[bank]),
        .read_desc_corrected_s5    (bank_desc_corrected_s5[bank])
    );

    // Return chase results
    assign chase_rsp_valid[bank] = bank_read_valid_s5[bank] && bank_read_chase_s5[bank];
    assign chase_rsp_list[bank] = ListW'(bank_read_index_s5[bank]);
    assign chase_rsp_desc[bank] = bank_read_desc_s5[bank];
    assign chase_rsp_uncorrectable[bank] = bank_desc_uncorrectable_s5[bank];

    // Queue read error events
    always_comb begin
      ecc_in[bank] = '0;
      ecc_in[bank].page = bank_read_page_s5[bank];
      ecc_in[bank].corrected = bank_desc_corrected_s5[bank] ||
          (!bank_read_chase_s5[bank] && bank_data_corrected_s5[bank]);
      ecc_in[bank].uncorrectable = bank_desc_uncorrectable_s5[bank] ||
          (!bank_read_chase_s5[bank] && bank_data_uncorrectable_s5[bank] != '0);
    end

    assign ecc_push[bank] = bank_read_valid_s5[bank] &&
        (ecc_in[bank].corrected || ecc_in[bank].uncorrectable);
  end

  // Collect grants per client
  always_comb begin
    wr_page_grant = 1'b0;
    lane_page_grant = '0;
    chase_req_grant = '0;
    splice_req_grant = 1'b0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      wr_page_grant = wr_page_grant || bank_grant[bank][BankClientWrite];
      for (int lane = 0; lane < NumUplinks; lane++) begin
        lane_page_grant[lane] = lane_page_grant[lane] || bank_grant[bank][BankClientLane+lane];
      end
      for (int list = 0; list < NumLists; list++) begin
        chase_req_grant[list] = chase_req_grant[list] || bank_grant[bank][BankClientChase+list];
      end
      splice_req_grant = splice_req_grant || bank_grant[bank][BankClientSplice];
    end
  end

  // Chain descriptor RAM
  bw_buffer_mgr_chain u_chain (
      .clk                       (clk),
      .rst_n                     (local_rst_n),
      .wr_chain_req_valid        (wr_chain_req),
      .wr_chain_req_addr         (wr_head_q.chain_addr),
      .wr_chain_req_desc         (wr_head_q.chain),
      .chain_wr_req_grant        (wr_chain_grant),
      .lane_chain_req_valid      (lane_chain_req),
      .lane_chain_req_addr       (lane_chain_addr),
      .chain_lane_req_grant      (lane_chain_grant),
      .rel_chain_req_valid       (rel_chain_req_valid),
      .rel_chain_req_addr        (rel_chain_req_addr),
      .rel_chain_req_poisoned    (rel_chain_req_poisoned),
      .chain_rel_req_grant       (chain_rel_req_grant),
      .chain_rsp_valid_s5        (chain_rsp_valid_s5),
      .chain_rsp_release_s5      (chain_rsp_release_s5),
      .chain_rsp_lane_s5         (),
      .chain_rsp_lanes_s5        (chain_rsp_lanes_s5),
      .chain_rsp_poisoned_s5     (chain_rsp_poisoned_s5),
      .chain_rsp_desc_s5         (chain_rsp_desc_s5),
      .chain_rsp_corrected_s5    (chain_rsp_corrected_s5),
      .chain_rsp_uncorrectable_s5(chain_rsp_uncorrectable_s5),
      .ecc_chain_room            (ecc_room[EccSourceChain])
  );

  assign chain_rel_rsp_valid = chain_rsp_valid_s5 && chain_rsp_release_s5;
  assign chain_rel_rsp_uncorrectable = chain_rsp_uncorrectable_s5;

  // Report chain descriptor errors
  always_comb begin
    ecc_in[EccSourceChain] = '0;
    ecc_in[EccSourceChain].page = chain_rsp_desc_s5.head;
    ecc_in[EccSourceChain].corrected = chain_rsp_corrected_s5;
    ecc_in[EccSourceChain].uncorrectable = chain_rsp_uncorrectable_s5;
  end

  assign ecc_push[EccSourceChain] = chain_rsp_valid_s5 &&
      (chain_rsp_corrected_s5 || chain_rsp_uncorrectable_s5);

  // Queue error events per source. Reads are held back unless the queue has room for every read
  // in flight, so no event is lost when several sources report errors at once.
  for (genvar source = 0; source < EccSources; source++) begin : g_ecc
    assign ecc_room[source] = ecc_count[source] <= EccCountW'(EccDepth - ReadsInFlight - 1);

    bw_fifo #(
        .WIDTH($bits(ecc_event_t)),
        .DEPTH(EccDepth)
    ) u_ecc_fifo (
        .clk      (clk),
        .rst_n    (local_rst_n),
        .in_valid (ecc_push[source]),
        .in_ready (ecc_in_ready[source]),
        .in_data  (ecc_in[source]),
        .out_valid(ecc_valid[source]),
        .out_ready(ecc_grant[source]),
        .out_data (ecc_out[source]),
        .count    (ecc_count[source])
    );
  end

  // Register lane responses
  for (genvar lane = 0; lane < NumUplinks; lane++) begin : g_lane_rsp
    logic page_hit;
    logic chain_hit;
    rd_rsp_t rsp;

    always_comb begin
      page_hit = 1'b0;
      rsp = '0;
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (bank_read_lanes_s5[bank][lane]) begin
          page_hit = 1'b1;
          rsp.data = bank_read_data_s5[bank];
          rsp.desc = bank_read_desc_s5[bank];
          rsp.data_uncorrectable = bank_data_uncorrectable_s5[bank];
          rsp.desc_uncorrectable = bank_desc_uncorrectable_s5[bank];
          rsp.data_corrected = bank_data_corrected_s5[bank];
          rsp.desc_corrected = bank_desc_corrected_s5[bank];
        end
      end
      chain_hit = chain_rsp_lanes_s5[lane];
      if (chain_hit) begin
        rsp.chain = chain_rsp_desc_s5;
        rsp.desc_uncorrectable = chain_rsp_uncorrectable_s5;
        rsp.desc_corrected = chain_rsp_corrected_s5;
      end
      rsp.kind = page_hit ? RD_PAGE : RD_CHAIN;
    end

    always_ff @(posedge clk or negedge local_rst_n) begin
      if (!local_rst_n) begin
        rsp_valid_q[lane] <= 1'b0;
      end else begin
        rsp_valid_q[lane] <= page_hit || chain_hit;
      end
    end

    always_ff @(posedge clk) begin
      if (page_hit || chain_hit) begin
        rsp_q[lane] <= rsp;
      end
    end
  end

  assign bm_fmt_rsp_valid = rsp_valid_q;
  assign bm_fmt_rsp = rsp_q;

  // Register the restart request
  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      restart_q <= 1'b0;
    end else begin
      restart_q <= cfg_bm_restart;
    end
  end

  // Free lists and ready queue
  bw_buffer_mgr_free #(
      .NumLists(NumLists)
  ) u_free (
      .clk                              (clk),
      .rst_n                            (local_rst_n),
      .bm_pa_page_valid                 (bm_pa_page_valid),
      .bm_pa_page                       (bm_pa_page),
      .pa_bm_page_take                  (pa_bm_page_take),
      .free_bank_chase_req_valid        (chase_req_valid),
      .free_bank_chase_req_page         (chase_req_page),
      .bank_free_chase_req_grant        (chase_req_grant),
      .bank_free_chase_rsp_valid        (chase_rsp_valid),
      .bank_free_chase_rsp_list         (chase_rsp_list),
      .bank_free_chase_rsp_desc         (chase_rsp_desc),
      .bank_free_chase_rsp_uncorrectable(chase_rsp_uncorrectable),
      .rel_free_valid                   (rel_free_valid),
      .rel_free_head                    (rel_free_head),
      .rel_free_tail                    (rel_free_tail),
      .rel_free_pages                   (rel_free_pages),
      .rel_free_poisoned                (rel_free_poisoned),
      .free_rel_ready                   (free_rel_ready),
      .cfg_bm_restart                   (restart_q),
      .free_bank_splice_req_valid       (splice_req_valid),
      .free_bank_splice_req_page        (splice_req_page),
      .free_bank_splice_req_desc        (splice_req_desc),
      .bank_free_splice_req_grant       (splice_req_grant),
      .free_mon_occupancy               (bm_mon_occupancy)
  );

  // Register release requests on entry
  bw_buffer_mgr_input #(
      .WIDTH($bits(release_req_t))
  ) u_rel_input (
      .clk        (clk),
      .rst_n      (local_rst_n),
      .ready_rst_n(root_rst_n),
      .in_valid   (st_bm_rel_valid),
      .in_data    (st_bm_rel),
      .in_ready   (bm_st_rel_ready),
      .out_valid  (rel_in_valid),
      .out_data   (rel_in),
      .out_ready  (rel_in_take),
      .out_entries(),
      .out_index  ()
  );

  // Release engine
  bw_buffer_mgr_release u_release (
      .clk                        (clk),
      .rst_n                      (local_rst_n),
      .st_bm_rel_valid            (rel_in_valid),
      .st_bm_rel                  (rel_in),
      .bm_st_rel_ready            (rel_in_take),
      .bm_st_rel_done_valid       (bm_st_rel_done_valid),
      .bm_st_rel_done_slot        (bm_st_rel_done_slot),
      .rel_chain_req_valid        (rel_chain_req_valid),
      .rel_chain_req_addr         (rel_chain_req_addr),
      .rel_chain_req_poisoned     (rel_chain_req_poisoned),
      .chain_rel_req_grant        (chain_rel_req_grant),
      .chain_rel_rsp_valid        (chain_rel_rsp_valid),
      .chain_rel_rsp_head         (chain_rsp_desc_s5.head),
      .chain_rel_rsp_tail         (chain_rsp_desc_s5.tail),
      .chain_rel_rsp_pages        (chain_rsp_desc_s5.pages),
      .chain_rel_rsp_poisoned     (chain_rsp_poisoned_s5),
      .chain_rel_rsp_uncorrectable(chain_rel_rsp_uncorrectable),
      .rel_free_valid             (rel_free_valid),
      .rel_free_head              (rel_free_head),
      .rel_free_tail              (rel_free_tail),
      .rel_free_pages             (rel_free_pages),
      .rel_free_poisoned          (rel_free_poisoned),
      .free_rel_ready             (free_rel_ready)
  );

  // Report error events
  bw_buffer_mgr_arb #(
      .N(EccSources)
  ) u_ecc_arb (
      .clk  (clk),
      .rst_n(local_rst_n),
      .req  (ecc_valid),
      .grant(ecc_grant)
  );

  always_ff @(posedge clk or negedge local_rst_n) begin
    if (!local_rst_n) begin
      ecc_q <= '0;
    end else begin
      ecc_q <= '0;
      for (int source = 0; source < EccSources; source++) begin
        if (ecc_grant[source]) begin
          ecc_q <= ecc_out[source];
        end
      end
    end
  end

  assign bm_mon_ecc = ecc_q;

endmodule
