// Model data export for the Python cross-check

program model_export;
  import rfl_model_pkg::*;

  initial begin
    $display("model_export: placeholder");
    $finish;
  end
endprogram
