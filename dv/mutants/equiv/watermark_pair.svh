// Watermark tracker and its mutant side by side

  logic gold_close_valid;
  slice_id_t gold_close_id;
  link_mask_t gold_st_dead;
  link_mask_t gold_cfg_dead;
  link_mask_t gold_passed;
  logic [NumLinks-1:0] gold_timeout;
  logic gold_forecast_valid;
  slice_id_t gold_forecast_id;
  forecast_t gold_forecast;
  logic gate_close_valid;
  slice_id_t gate_close_id;
  link_mask_t gate_st_dead;
  link_mask_t gate_cfg_dead;
  link_mask_t gate_passed;
  logic [NumLinks-1:0] gate_timeout;
  logic gate_forecast_valid;
  slice_id_t gate_forecast_id;
  forecast_t gate_forecast;

  bw_watermark gold (
      .clk(clk),
      .rst_n(rst_n),
      .rtr_wm_valid(rtr_wm_valid),
      .rtr_wm_time(rtr_wm_time),
      .rtr_wm_pending(rtr_wm_pending),
      .rx_wm_activity(rx_wm_activity),
      .rx_wm_capture(rx_wm_capture),
      .rx_wm_age(rx_wm_age),
      .cfg_wm_link_timeout(cfg_wm_link_timeout),
      .st_wm_run_start(st_wm_run_start),
      .st_wm_running(st_wm_running),
      .st_wm_oldest_valid(st_wm_oldest_valid),
      .st_wm_oldest(st_wm_oldest),
      .wm_st_close_valid(gold_close_valid),
      .wm_st_close_id(gold_close_id),
      .wm_st_dead_mask(gold_st_dead),
      .st_wm_cand_valid(st_wm_cand_valid),
      .st_wm_cand(st_wm_cand),
      .wm_st_forecast_valid(gold_forecast_valid),
      .wm_st_forecast_id(gold_forecast_id),
      .wm_st_forecast(gold_forecast),
      .wm_cfg_dead_mask(gold_cfg_dead),
      .wm_adm_passed(gold_passed),
      .wm_mon_timeout(gold_timeout)
  );

  bw_watermark_mutant gate (
      .clk(clk),
      .rst_n(rst_n),
      .rtr_wm_valid(rtr_wm_valid),
      .rtr_wm_time(rtr_wm_time),
      .rtr_wm_pending(rtr_wm_pending),
      .rx_wm_activity(rx_wm_activity),
      .rx_wm_capture(rx_wm_capture),
      .rx_wm_age(rx_wm_age),
      .cfg_wm_link_timeout(cfg_wm_link_timeout),
      .st_wm_run_start(st_wm_run_start),
      .st_wm_running(st_wm_running),
      .st_wm_oldest_valid(st_wm_oldest_valid),
      .st_wm_oldest(st_wm_oldest),
      .wm_st_close_valid(gate_close_valid),
      .wm_st_close_id(gate_close_id),
      .wm_st_dead_mask(gate_st_dead),
      .st_wm_cand_valid(st_wm_cand_valid),
      .st_wm_cand(st_wm_cand),
      .wm_st_forecast_valid(gate_forecast_valid),
      .wm_st_forecast_id(gate_forecast_id),
      .wm_st_forecast(gate_forecast),
      .wm_cfg_dead_mask(gate_cfg_dead),
      .wm_adm_passed(gate_passed),
      .wm_mon_timeout(gate_timeout)
  );
