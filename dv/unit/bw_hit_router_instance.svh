// Hit router instance of the small router testbenches

logic clk;
logic rst_n;
logic [NumLinks-1:0] rx_rtr_valid;
logic [NumLinks-1:0] rtr_rx_ready;
rx_item_t [NumLinks-1:0] rx_rtr_item;
logic st_rtr_open_valid;
logic rtr_st_open_ready;
win_open_t st_rtr_open;
logic st_rtr_close_valid;
logic rtr_st_close_ready;
slot_t st_rtr_close_slot;
link_mask_t st_rtr_next_mask;
logic st_rtr_started;
logic st_rtr_running;
tick_time_t st_rtr_run_start_time;
window_tag_t st_rtr_window_tag;
logic rtr_st_beyond;
logic rtr_st_far;
logic st_rtr_drop_waiting;
logic rtr_st_drop_busy;
logic rtr_st_drop_valid;
tick_time_t rtr_st_drop_time;
window_tag_t rtr_st_beyond_tag;
link_mask_t rtr_adm_waiting;
link_mask_t rtr_adm_armed_hold;
link_mask_t adm_rtr_crowded = '0;
logic rtr_st_depth_hold;
logic [NumLinks-1:0] rx_rtr_overflow = '0;

// No commit is armed here
logic cfg_st_arm_valid = 1'b0;
slice_id_t cfg_st_arm_target = '0;
policy_e cfg_st_arm_policy = POLICY_HOLD;
logic st_cfg_arm_done = 1'b0;
logic st_cfg_arm_accepted = 1'b0;
link_mask_t st_rtr_armed_mask = '0;
logic [1:0] rtr_pa_valid;
rtr_item_t [1:0] rtr_pa_item;
logic pa_rtr_ready;
logic [1:0] rtr_wm_valid;
link_time_t [1:0] rtr_wm_time;
link_mask_t rtr_wm_pending;
logic [1:0] rtr_mon_valid;
hit_event_t [1:0] rtr_mon_event;

bw_hit_router u_router (.*);

// No waiting hits are dropped here
assign st_rtr_drop_waiting = 1'b0;

initial begin
  clk = 1'b0;
  forever #1 clk = ~clk;
end
