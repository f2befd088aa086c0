#!/usr/bin/env bash
# Build the model export program and compare its output with py3gpp and NumPy
set -eu
cd "$(dirname "$0")/.."
build=${BUILD:-build}
mkdir -p $build/model/out
echo "check_model: building the model export program"
verilator --binary --timing -Wno-lint -Wno-style -Idv/model dv/model/rfl_model_pkg.sv \
  dv/model/model_export.sv --top-module model_export -Mdir $build/model > $build/model/build.log 2>&1 \
  || { tail -20 $build/model/build.log; exit 1; }
echo "check_model: exporting sequences, CP lengths, grids, equalizer and receiver cases"
rm -rf $build/model/out && mkdir -p $build/model/out
$build/model/Vmodel_export +outdir=$build/model/out
status=0
echo "check_model: comparing with py3gpp and NumPy"
python3 dv/py/check_model_py3gpp.py $build/model/out || status=1
echo "check_model: checking the two-layer equalizer against a NumPy MMSE reference"
python3 dv/py/check_mmse_numpy.py $build/model/out || status=1
echo "check_model: building the SSB model export program"
mkdir -p $build/model_ssb
verilator --binary --timing -Wno-lint -Wno-style -Idv/model dv/model/rfl_model_pkg.sv \
  dv/model/ssb_export.sv --top-module ssb_export -Mdir $build/model_ssb > $build/model_ssb/build.log 2>&1 \
  || { tail -20 $build/model_ssb/build.log; exit 1; }
echo "check_model: exporting SSB grids, burst timing, waveforms and captures"
rm -rf $build/model_ssb/out && mkdir -p $build/model_ssb/out
$build/model_ssb/Vssb_export +outdir=$build/model_ssb/out
echo "check_model: comparing the SSB model with py3gpp and NumPy"
python3 dv/py/check_ssb_py3gpp.py $build/model_ssb/out || status=1
echo "check_model: building the PDCCH DMRS export program"
mkdir -p $build/model_pdcch
verilator --binary --timing -Wno-lint -Wno-style -Idv/model dv/model/rfl_model_pkg.sv \
  dv/model/pdcch_export.sv --top-module pdcch_export -Mdir $build/model_pdcch > $build/model_pdcch/build.log 2>&1 \
  || { tail -20 $build/model_pdcch/build.log; exit 1; }
rm -rf $build/model_pdcch/out && mkdir -p $build/model_pdcch/out
$build/model_pdcch/Vpdcch_export +outdir=$build/model_pdcch/out
echo "check_model: comparing the PDCCH DMRS with py3gpp"
python3 dv/py/check_pdcch_py3gpp.py $build/model_pdcch/out || status=1
exit $status
