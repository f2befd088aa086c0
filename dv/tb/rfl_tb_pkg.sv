// Top-level testbench package

package rfl_tb_pkg;
  timeunit 1ps;
  timeprecision 1ps;
  import rfl_model_pkg::*;

  `include "rfl_tb_regs.svh"
  `include "rfl_tb_log.svh"
  `include "rfl_apb_driver.svh"
  `include "rfl_axis_sink.svh"
  `include "rfl_cs_checker.svh"
  `include "rfl_watchdog.svh"
  `include "rfl_model_io.svh"
  `include "rfl_sample_driver.svh"
  `include "rfl_tb_plan.svh"
  `include "rfl_demapper.svh"
  `include "rfl_scoreboard.svh"
  `include "rfl_coverage.svh"
  `include "rfl_firmware.svh"
  `include "rfl_env.svh"
  `include "rfl_tests_base.svh"
  `include "rfl_tests_traffic.svh"
  `include "rfl_tests_control.svh"
  `include "rfl_tests_config.svh"
  `include "rfl_tests_layers.svh"
  `include "rfl_tests_ssb.svh"
  `include "rfl_tests_ssb_order.svh"
  `include "rfl_tests_ssb_quant.svh"
  `include "rfl_tests_ssb_fill.svh"
  `include "rfl_tests_tracking.svh"
  `include "rfl_tests_pdcch.svh"
  `include "rfl_tests_events.svh"
  `include "rfl_tb_main.svh"
endpackage
