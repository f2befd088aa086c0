// Calls into the reference model

class rfl_model_io;
  static function void enumerate(rfl_carrier c, rfl_job job, output rfl_re_exp res[$]);
    rfl_ref_rx::enumerate(c, job, res);
  endfunction

  static function void predict(rfl_ref_rx ref_rx, rfl_carrier c, rfl_job job, longint first_pair,
                               int shift[14], rfl_wiener w, output rfl_re_exp res[$]);
    ref_rx.predict_shifted(c, job, first_pair, shift, w, res);
  endfunction

  static function bit bounds(rfl_re_exp e, real x_re, real x_im, real sinr, output string why);
    bit ok;
    rfl_bounds_ok_impl(e, x_re, x_im, sinr, ok, why);
    return ok;
  endfunction

  static function bit tx_value(rfl_transceiver tx, bit [7:0] tag, int sym, int sc, int layer,
                               output real re, output real im);
    if (!tx.tx_sent(tag, sym, sc, layer)) return 0;
    tx.tx_re(tag, sym, sc, re, im, layer);
    return 1;
  endfunction
endclass
