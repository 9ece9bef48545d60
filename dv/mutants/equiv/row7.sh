#!/usr/bin/env bash
# Row 7: jr_cmd_decode with and without the mutant
set -euo pipefail
cd "$(dirname "$0")/../../.."
invariants=()
for copy in a b c; do
  data="u_data_u_copy_${copy}_value_q"
  invariants+=(--exclude "u_data.u_copy_${copy}.value_q"
    --invariant "gold_state[3:2] != 2'd1 || gold_${data}[8:0] == gate_${data}[8:0]"
    --invariant "gold_state[3:2] != 2'd2 || gold_${data}[15:9] == gate_${data}[15:9]"
    --invariant "gold_state[3:2] != 2'd3 || gold_${data} == gate_${data}")
done
python3 dv/mutants/equiv/equiv.py 7 jr_cmd_decode rtl/pkg/jr_pkg.sv rtl/lib/jr_tmr_copy.sv \
  rtl/lib/jr_tmr_reg.sv rtl/periph/jr_cmd_decode.sv --engine "smtbmc yices" --depth 3 \
  --expose state "${invariants[@]}"
