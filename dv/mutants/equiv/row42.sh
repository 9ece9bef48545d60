#!/usr/bin/env bash
# Row 42: jr_pix_window with and without the mutant, with the ToA compared where the window rises
set -euo pipefail
cd "$(dirname "$0")/../../.."
INV=()
for p in $(seq 0 15); do
  INV+=(--invariant "!gold_window_tot_rise_o[$p] || gold_window_staging_toa_o[$((p*4))+:4] == gate_window_staging_toa_o[$((p*4))+:4]")
done
python3 dv/mutants/equiv/equiv.py 42 jr_pix_window rtl/pkg/jr_pkg.sv rtl/matrix/jr_pix_window.sv \
  --depth 3 --exclude window_staging_toa_o "${INV[@]}"
