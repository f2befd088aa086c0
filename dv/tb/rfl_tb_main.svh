// Test selection

task automatic rfl_test_main(virtual rfl_sys_if sys, virtual rfl_apb_if apb_vif,
                             virtual rfl_in_if in_vif, virtual rfl_axis_if data_vif,
                             virtual rfl_axis_if ctrl_vif);
  string name;
  int unsigned seed = 1;
  rfl_env env;
  rfl_test test;
  if (!$value$plusargs("TEST=%s", name)) name = "regs";
  void'($value$plusargs("SEED=%d", seed));
  rfl_log::sys = sys;
  rfl_log::test_name = name;
  // Hold the block in reset from power-up, so that it takes no clock edge
  // from its random initial state before the test's first hardware reset
  sys.rst_n = 1'b0;
  env = new(sys, apb_vif, in_vif, data_vif, ctrl_vif, seed);
  case (name)
    "regs": test = rfl_test_regs::new(env, name);
    "e2e_30k": begin
      rfl_test_e2e t = new(env, name, 1, 6);
      test = t;
    end
    "e2e_15k": begin
      rfl_test_e2e t = new(env, name, 0, 3);
      test = t;
    end
    "overrun": test = rfl_test_overrun::new(env, name);
    "latency_dmrs3": begin
      rfl_test_latency t = new(env, name, 0);
      test = t;
    end
    "latency_dmrs3_11": begin
      rfl_test_latency t = new(env, name, 1);
      test = t;
    end
    "hw_reset": test = rfl_test_hw_reset::new(env, name);
    "soft_reset": test = rfl_test_soft_reset::new(env, name);
    "late": test = rfl_test_late::new(env, name);
    "no_context": test = rfl_test_no_context::new(env, name);
    "attach": test = rfl_test_attach::new(env, name);
    "carrier": test = rfl_test_carrier::new(env, name);
    "slip_window": test = rfl_test_slip_window::new(env, name);
    "cfo": test = rfl_test_cfo::new(env, name);
    "dc_agc": test = rfl_test_dc_agc::new(env, name);

    // Two layers, on their own tests and on one-layer tests with two-layer jobs
    "layers_e2e": begin
      rfl_test_e2e t = new(env, name, 1, 6);
      env.job_gen.pct_two_layers = 100;
      test = t;
    end
    "layers_cdm": test = rfl_test_layers_cdm::new(env, name);
    "layers_prg": test = rfl_test_layers_prg::new(env, name);
    "layers_irc": test = rfl_test_layers_irc::new(env, name);
    "layers_overrun": begin
      test = rfl_test_overrun::new(env, name);
      env.job_gen.pct_two_layers = 100;
    end
    "layers_soft_reset": begin
      test = rfl_test_soft_reset::new(env, name);
      env.job_gen.pct_two_layers = 100;
    end
    "layers_hw_reset": begin
      test = rfl_test_hw_reset::new(env, name);
      env.job_gen.pct_two_layers = 100;
    end
    "latency2_dmrs3": begin
      rfl_test_latency t = new(env, name, 0, 2);
      test = t;
    end
    "latency2_dmrs3_11": begin
      rfl_test_latency t = new(env, name, 1, 2);
      test = t;
    end
    "latency2_attach": begin
      rfl_test_latency t = new(env, name, 0, 2, 1);
      test = t;
    end
    "sinr": test = rfl_test_sinr::new(env, name);
    "cellsearch": test = rfl_test_cellsearch::new(env, name);
    "ssb_weak_early": begin
      rfl_test_search_directed t = new(env, name, 0);
      test = t;
    end
    "ssb_half_sc": begin
      rfl_test_search_directed t = new(env, name, 1);
      test = t;
    end
    "ssb_half_sc30": begin
      rfl_test_search_directed t = new(env, name, 2);
      test = t;
    end
    "ssb_search_carrier15": begin
      rfl_test_search_directed t = new(env, name, 3);
      test = t;
    end
    "ssb_search_carrier30": begin
      rfl_test_search_directed t = new(env, name, 4);
      test = t;
    end
    "ssb_search_adjacent15": begin
      rfl_test_search_directed t = new(env, name, 5);
      test = t;
    end
    "ssb_search_adjacent30": begin
      rfl_test_search_directed t = new(env, name, 6);
      test = t;
    end
    "ssb_search_loaded": test = rfl_test_search_loaded::new(env, name);
    "ssb_reset": test = rfl_test_ssb_reset::new(env, name);
    "ssb_30k_on_15k": begin
      rfl_test_connected t = new(env, name, 0);
      test = t;
    end
    "ssb_15k_on_30k": begin
      rfl_test_connected t = new(env, name, 1);
      test = t;
    end
    "ssb_pdsch_overlap": begin
      rfl_test_connected t = new(env, name, 2);
      test = t;
    end
    "ssb_neighbours": begin
      rfl_test_connected t = new(env, name, 3);
      test = t;
    end
    "ssb_ctrl_hold": begin
      rfl_test_connected t = new(env, name, 4);
      test = t;
    end
    "ssb_cp_gap": begin
      rfl_test_connected t = new(env, name, 5);
      test = t;
    end
    "ssb_pbch_reset": begin
      rfl_test_connected t = new(env, name, 6);
      test = t;
    end
    "ssb_adjacent_30k_on_15k": begin
      rfl_test_connected t = new(env, name, 7);
      test = t;
    end
    "ssb_adjacent_15k_on_30k": begin
      rfl_test_connected t = new(env, name, 8);
      test = t;
    end
    "ssb_strong_neighbour": begin
      rfl_test_connected t = new(env, name, 9);
      test = t;
    end
    "ssb_order_30k": begin
      rfl_test_ssb_order t = new(env, name, 0);
      test = t;
    end
    "ssb_order_30k_on_15k": begin
      rfl_test_ssb_order t = new(env, name, 1);
      test = t;
    end
    "ssb_order_walk": begin
      rfl_test_ssb_order t = new(env, name, 2);
      test = t;
    end
    "ssb_weak15": begin
      rfl_test_ssb_weak t = new(env, name, 0);
      test = t;
    end
    "ssb_weak30": begin
      rfl_test_ssb_weak t = new(env, name, 1);
      test = t;
    end
    "ssb_pss_overlap": test = rfl_test_ssb_pss_overlap::new(env, name, 0);
    "ssb_pss_overlap_flat": test = rfl_test_ssb_pss_overlap::new(env, name, 1);
    "ssb_fill_pbch30": begin
      rfl_test_ssb_fill t = new(env, name, 0);
      test = t;
    end
    "ssb_fill_pdcch30": begin
      rfl_test_ssb_fill t = new(env, name, 1);
      test = t;
    end
    "ssb_fill_30k_on_15k": begin
      rfl_test_ssb_fill t = new(env, name, 2);
      test = t;
    end
    "ssb_fill_prev_slot": begin
      rfl_test_ssb_fill t = new(env, name, 3);
      test = t;
    end
    "ssb_fill_walk": begin
      rfl_test_ssb_fill t = new(env, name, 4);
      test = t;
    end

    // Tracking and the carrier phase
    "trk_carrier_30k": begin
      rfl_test_trk_carrier t = new(env, name, 1);
      test = t;
    end
    "trk_carrier_15k": begin
      rfl_test_trk_carrier t = new(env, name, 0);
      test = t;
    end
    "trk_window_30k": begin
      rfl_test_trk_window t = new(env, name, 1);
      test = t;
    end
    "trk_window_15k": begin
      rfl_test_trk_window t = new(env, name, 0);
      test = t;
    end
    "trk_unlock": test = rfl_test_trk_unlock::new(env, name);
    "trk_hold": test = rfl_test_trk_hold::new(env, name);
    "trk_pull_in": begin
      rfl_test_trk_freq t = new(env, name, 0);
      test = t;
    end
    "trk_step": begin
      rfl_test_trk_freq t = new(env, name, 1);
      test = t;
    end
    "trk_indep_slots": begin
      rfl_test_trk_freq t = new(env, name, 2);
      test = t;
    end
    "trk_drift": test = rfl_test_trk_drift::new(env, name);
    "trk_drift_selective": test = rfl_test_trk_drift_selective::new(env, name);
    "trk_ramp": test = rfl_test_trk_ramp::new(env, name);
    "trk_nco": test = rfl_test_trk_nco::new(env, name);
    "trk_numerology": test = rfl_test_trk_numerology::new(env, name);
    // PDCCH path, numerology change under load
    "pdcch_noise": begin
      rfl_test_pdcch_noise t = new(env, name, 0);
      test = t;
    end
    "pdcch_dc": begin
      rfl_test_pdcch_noise t = new(env, name, 1);
      test = t;
    end
    "pdcch_gran": test = rfl_test_pdcch_gran::new(env, name);
    "pdcch_edges": test = rfl_test_pdcch_edges::new(env, name);
    "pdcch_pdsch": test = rfl_test_pdcch_pdsch::new(env, name);
    "pdcch_soft_reset": begin
      rfl_test_pdcch_reset t = new(env, name, 0);
      test = t;
    end
    "pdcch_hw_reset": begin
      rfl_test_pdcch_reset t = new(env, name, 1);
      test = t;
    end
    "pdcch_invalid": test = rfl_test_pdcch_invalid::new(env, name);
    "pdcch_ctrl_hold": begin
      rfl_test_pdcch_overrun t = new(env, name, 0);
      test = t;
    end
    "pdcch_overrun": begin
      rfl_test_pdcch_overrun t = new(env, name, 1);
      test = t;
    end
    "pdcch_overlap": test = rfl_test_pdcch_overlap::new(env, name);
    "numerology_15_30": begin
      rfl_test_pdcch_numerology t = new(env, name, 0, 0);
      test = t;
    end
    "numerology_30_15": begin
      rfl_test_pdcch_numerology t = new(env, name, 1, 0);
      test = t;
    end
    "numerology_15_30_hold": begin
      rfl_test_pdcch_numerology t = new(env, name, 0, 1);
      test = t;
    end
    "numerology_30_15_hold": begin
      rfl_test_pdcch_numerology t = new(env, name, 1, 1);
      test = t;
    end
    "events": test = rfl_test_events::new(env, name);
    "search_results": test = rfl_test_search_results::new(env, name);
    default: begin
      $display("TEST FAILED: unknown test %s", name);
      $fatal(1, "unknown test %s", name);
    end
  endcase
  rfl_log::info($sformatf("test %s, seed %0d", name, seed));
  test.run();
endtask
