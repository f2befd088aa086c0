// Rafaela-OFDM reference model

package rfl_model_pkg;

  typedef class rfl_ssb_air;
  typedef class rfl_pdcch_model;

  `include "rfl_model_util.svh"
  `include "rfl_model_config.svh"
  `include "rfl_model_job.svh"
  `include "rfl_model_wiener.svh"
  `include "rfl_model_nr.svh"
  `include "rfl_model_transceiver.svh"
  `include "rfl_model_ref_rx.svh"
  `include "rfl_model_pdcch.svh"
  `include "rfl_model_ssb.svh"

endpackage
