// Page assembly instance of the unit testbenches

logic [1:0] bm_pa_page_valid;
page_t [1:0] bm_pa_page;
logic [1:0] pa_bm_page_take;
logic pa_bm_wr_valid;
wr_req_t pa_bm_wr;
logic bm_pa_wr_ready;
logic pa_st_chain_valid;
slot_t pa_st_chain_slot;
link_t pa_st_chain_link;
logic pa_st_trunc_valid;
slot_t pa_st_trunc_slot;
logic [1:0] pa_st_page_valid;
slot_t [1:0] pa_st_page_slot;
logic [1:0] pa_mon_valid;
hit_event_t [1:0] pa_mon_event;

bw_page_assembly u_page_assembly (
    .clk(clk),
    .rst_n(rst_n),
    .rtr_pa_valid(rtr_pa_valid),
    .rtr_pa_item(rtr_pa_item),
    .pa_rtr_ready(pa_rtr_ready),
    .bm_pa_page_valid(bm_pa_page_valid),
    .bm_pa_page(bm_pa_page),
    .pa_bm_page_take(pa_bm_page_take),
    .pa_bm_wr_valid(pa_bm_wr_valid),
    .pa_bm_wr(pa_bm_wr),
    .bm_pa_wr_ready(bm_pa_wr_ready),
    .pa_st_chain_valid(pa_st_chain_valid),
    .pa_st_chain_slot(pa_st_chain_slot),
    .pa_st_chain_link(pa_st_chain_link),
    .pa_st_trunc_valid(pa_st_trunc_valid),
    .pa_st_trunc_slot(pa_st_trunc_slot),
    .pa_st_page_valid(pa_st_page_valid),
    .pa_st_page_slot(pa_st_page_slot),
    .pa_mon_valid(pa_mon_valid),
    .pa_mon_event(pa_mon_event)
);
