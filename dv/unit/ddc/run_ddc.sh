#!/usr/bin/env bash
# =============================================================================
# run_ddc.sh : stimulus, simulation and model check of one jcs_ddc test
# =============================================================================
set -euo pipefail
test=$1
dir=$2
seed=$3
python=${PYTHON:-python3}
here=dv/unit/ddc

"$python" "$here/ddc_model.py" stim "$test" "$dir/$test.hex"
"$dir/Vtb_ddc" +test="$test" +stim="$dir/$test.hex" +log="$dir/$test.log" +seed="$seed" \
  +verilator+rand+reset+2 +verilator+seed+"$seed"
"$python" "$here/ddc_model.py" check "$test" "$dir/$test.log" rtl/ddc/jcs_ddc_coef_pkg.sv
