#!/usr/bin/env bash
# Row 15: jr_cfg with and without the mutant
set -euo pipefail
cd "$(dirname "$0")/../../.."
python3 dv/mutants/equiv/equiv.py 15 jr_cfg rtl/pkg/jr_pkg.sv rtl/pkg/jr_regs_pkg.sv rtl/periph/jr_trig_pkg.sv \
  rtl/lib/jr_reset_sync.sv rtl/lib/jr_ram_1r1w.sv rtl/lib/jr_fifo.sv rtl/lib/jr_tmr_copy.sv \
  rtl/lib/jr_tmr_reg.sv rtl/periph/jr_bx_timer.sv rtl/periph/jr_cfg_counter.sv \
  rtl/periph/jr_cfg_pixcfg.sv rtl/periph/jr_cfg.sv --depth 3
