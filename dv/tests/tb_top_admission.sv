// Admission control tests under both loss policies

module tb_top_adm_r2_hold;
  bw_adm_test #(.Name("tb_top_adm_r2_hold"), .Scenario("r2"), .Policy(1'b0)) test ();
endmodule

module tb_top_adm_r2_truncate;
  bw_adm_test #(.Name("tb_top_adm_r2_truncate"), .Scenario("r2"), .Policy(1'b1)) test ();
endmodule

module tb_top_adm_r3_hold;
  bw_adm_test #(.Name("tb_top_adm_r3_hold"), .Scenario("r3"), .Policy(1'b0)) test ();
endmodule

module tb_top_adm_dr3_hold;
  bw_adm_test #(.Name("tb_top_adm_dr3_hold"), .Scenario("dr3"), .Policy(1'b0)) test ();
endmodule

module tb_top_adm_dr3_truncate;
  bw_adm_test #(.Name("tb_top_adm_dr3_truncate"), .Scenario("dr3"), .Policy(1'b1)) test ();
endmodule

module tb_top_adm_dr4_hold;
  bw_adm_test #(.Name("tb_top_adm_dr4_hold"), .Scenario("dr4"), .Policy(1'b0)) test ();
endmodule

module tb_top_adm_dr4_hold_ignored;
  bw_adm_test #(
      .Name("tb_top_adm_dr4_hold_ignored"),
      .Scenario("dr4"),
      .Policy(1'b0),
      .IgnoreHold(1'b1)
  ) test ();
endmodule

module tb_top_adm_dr4_truncate;
  bw_adm_test #(
      .Name("tb_top_adm_dr4_truncate"),
      .Scenario("dr4"),
      .Policy(1'b1),
      .IgnoreHold(1'b1)
  ) test ();
endmodule

module tb_top_adm_catchup_hold;
  bw_adm_test #(.Name("tb_top_adm_catchup_hold"), .Scenario("catchup"), .Policy(1'b0)) test ();
endmodule

module tb_top_adm_catchup_truncate;
  bw_adm_test #(
      .Name("tb_top_adm_catchup_truncate"),
      .Scenario("catchup"),
      .Policy(1'b1)
  ) test ();
endmodule

module tb_top_adm_full_window_truncate;
  bw_adm_test #(
      .Name("tb_top_adm_full_window_truncate"),
      .Scenario("full_window"),
      .Policy(1'b1)
  ) test ();
endmodule

module tb_top_adm_dr10_hold;
  bw_adm_test #(.Name("tb_top_adm_dr10_hold"), .Scenario("dr10"), .Policy(1'b0)) test ();
endmodule

module tb_top_adm_dr10_truncate;
  bw_adm_test #(.Name("tb_top_adm_dr10_truncate"), .Scenario("dr10"), .Policy(1'b1)) test ();
endmodule

module tb_top_adm_close_fill_hold;
  bw_adm_test #(.Name("tb_top_adm_close_fill_hold"), .Scenario("close_fill"), .Policy(1'b0))
      test ();
endmodule

module tb_top_adm_close_fill_truncate;
  bw_adm_test #(
      .Name("tb_top_adm_close_fill_truncate"),
      .Scenario("close_fill"),
      .Policy(1'b1)
  ) test ();
endmodule

module tb_top_overload;
  bw_adm_test #(.Name("tb_top_overload"), .Scenario("overload"), .Policy(1'b1), .Slices(1000))
      test ();
endmodule

module tb_top_overload_hold;
  bw_adm_test #(
      .Name("tb_top_overload_hold"),
      .Scenario("overload"),
      .Policy(1'b0),
      .Slices(1000)
  ) test ();
endmodule

module tb_top_overload_short;
  bw_adm_test #(
      .Name("tb_top_overload_short"),
      .Scenario("overload"),
      .Policy(1'b1),
      .Slices(100)
  ) test ();
endmodule

module tb_top_adm_late_truncate;
  bw_adm_test #(
      .Name("tb_top_adm_late_truncate"),
      .Scenario("late_truncate"),
      .Policy(1'b1)
  ) test ();
endmodule

module tb_top_adm_drain_clear_hold;
  bw_adm_test #(.Name("tb_top_adm_drain_clear_hold"), .Scenario("drain_clear"), .Policy(1'b0))
      test ();
endmodule

module tb_top_adm_drain_clear_truncate;
  bw_adm_test #(
      .Name("tb_top_adm_drain_clear_truncate"),
      .Scenario("drain_clear"),
      .Policy(1'b1)
  ) test ();
endmodule
