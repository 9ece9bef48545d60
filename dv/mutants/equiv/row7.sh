#!/usr/bin/env bash
# Row 7: jr_cmd_decode with and without the mutant
set -euo pipefail
cd "$(dirname "$0")/../../.."
python3 dv/mutants/equiv/equiv.py 7 jr_cmd_decode rtl/pkg/jr_pkg.sv rtl/lib/jr_tmr_copy.sv \
  rtl/lib/jr_tmr_reg.sv rtl/periph/jr_cmd_decode.sv --engine "smtbmc yices" --depth 3 \
  --exclude data_q --expose state \
  --invariant "gold_state[3:2] != 2'd1 || gold_data_q[8:0] == gate_data_q[8:0]" \
  --invariant "gold_state[3:2] != 2'd2 || gold_data_q[15:9] == gate_data_q[15:9]" \
  --invariant "gold_state[3:2] != 2'd3 || gold_data_q == gate_data_q"
