#!/usr/bin/env bash
# Row 11: jr_trig_lookup with and without the mutant
set -euo pipefail
cd "$(dirname "$0")/../../.."
python3 dv/mutants/equiv/equiv.py 11 jr_trig_lookup rtl/pkg/jr_pkg.sv rtl/periph/jr_trig_pkg.sv \
  rtl/periph/jr_trig_lookup.sv --depth 3 \
  --exclude found_offset_q --invariant "!gold_found_q || gold_found_offset_q == gate_found_offset_q"
