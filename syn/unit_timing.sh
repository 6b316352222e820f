#!/usr/bin/env bash
# =============================================================================
# unit_timing.sh : slow-corner timing, cells and area per unit
# =============================================================================
# Usage: syn/unit_timing.sh <hierarchical netlist> <output folder>
set -euo pipefail

netlist=$1
out=$2
here=$(cd "$(dirname "$0")" && pwd)
mkdir -p "$out"

# Unit modules kept by hierarchical synthesis, and the whole design
units="jcs_ofdm $(grep -o '^module \\\?jcs_\(ddc\|acq\|fft\|pilot\|loop\|eq\|csr\)\$[^ ]*' "$netlist" \
  | sed 's/^module \\\?//')"

tag_of() {
  echo "$1" | sed -e 's/\$.*//' -e "s/$/$(echo "$1" | sed -n 's/.*g_branch\[\([0-9]\)\].*/_b\1/p')/"
}

for unit in $units; do
  tag=$(tag_of "$unit")
  NETLIST=$netlist UNIT=$(echo "$unit" | sed 's/\([][]\)/\\\1/g') OUT=$out/$tag \
    openroad -no_splash -exit "$here/unit_sta.tcl" > "$out/$tag.log" 2>&1 &
done
wait

status=0
for unit in $units; do
  tag=$(tag_of "$unit")
  if grep -q "^UNIT" "$out/$tag.log"; then
    python3 "$here/unit_paths.py" "$out/$tag.json" 5 > "$out/$tag.paths" || status=1
  else
    echo "unit_timing: no timing for $unit, see $out/$tag.log"
    status=1
  fi
done
exit $status
