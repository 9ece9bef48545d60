#!/usr/bin/env bash
# Row 11: jr_trig_bcast with and without the mutant
set -euo pipefail
cd "$(dirname "$0")/../../.."
python3 dv/mutants/equiv/equiv.py 11 jr_trig_bcast rtl/pkg/jr_pkg.sv rtl/periph/jr_trig_pkg.sv \
  rtl/lib/jr_tmr_copy.sv rtl/lib/jr_tmr_reg.sv rtl/periph/jr_trig_bcast.sv --depth 3 \
  --exclude found_offset_q --invariant "!gold_found_q || gold_found_offset_q == gate_found_offset_q"
