#!/usr/bin/env bash
# Build and run the encoder testbench: run.sh [seed ...], with TB_PARAMS for -G overrides
set -euo pipefail
root=$(cd "$(dirname "$0")/../../.." && pwd)
work=${BUILD_DIR:-$root/build/evb}/tb_enc${TB_NAME:-}
mkdir -p "$work"
cd "$root"
echo "[run] building tb_enc in $work"
verilator --binary --timing --assert --timescale 1ns/1ps -Wall -Wno-fatal -j 2 \
  --x-assign unique --x-initial unique \
  -Mdir "$work/obj" -o tb_enc --top-module tb_enc \
  -f dv/unit/enc/tb_enc.f lint/verilator.vlt ${TB_PARAMS:-} > "$work/build.log" 2>&1 || {
  cat "$work/build.log"
  exit 1
}
status=0
for seed in "${@:-1}"; do
  echo "[run] tb_enc seed $seed"
  "$work/obj/tb_enc" +verilator+seed+"$seed" +verilator+rand+reset+2 +seed="$seed" +verilator+coverage+file+"$work/coverage-$seed.dat" \
    | tee "$work/seed-$seed.log" || status=1
done
exit $status
