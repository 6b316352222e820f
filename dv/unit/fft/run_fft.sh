#!/usr/bin/env bash
# =============================================================================
# run_fft.sh : run one jcs_fft test and check its log with NumPy
# =============================================================================
# Usage: run_fft.sh <python> <binary> <test> <log> <simulator arguments...>
set -eu
python=$1
binary=$2
test=$3
log=$4
shift 4
"$binary" +test="$test" +log="$log" "$@"
"$python" "$(dirname "$0")/check_fft.py" "$log"
