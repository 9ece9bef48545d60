#!/usr/bin/env bash
# Row 5: jr_enc with and without the mutant, with the coding pipeline kept clean above each length
set -euo pipefail
cd "$(dirname "$0")/../../.."
ENC="rtl/pkg/jr_pkg.sv rtl/periph/jr_evb_pkg.sv rtl/lib/jr_fifo.sv rtl/lib/jr_ram_1r1w.sv rtl/periph/jr_enc_code.sv rtl/periph/jr_enc_pack.sv rtl/periph/jr_enc.sv"
c=gold_u_code_
INV=()
INV+=(--invariant "(${c}region_code_s1 >> ${c}region_length_s1) == 0 && ${c}region_length_s1 <= 17 && ${c}hits_s1 <= 16")
for r in 0 1 2 3; do INV+=(--invariant "(${c}row_code_s1[$((r*6))+:6] >> ${c}row_length_s1[$((r*3))+:3]) == 0 && ${c}row_length_s1[$((r*3))+:3] <= 6"); done
INV+=(--invariant "(${c}header_s2 >> ${c}header_length_s2) == 0 && ${c}header_length_s2 <= 24")
for h in 0 1; do INV+=(--invariant "(${c}half_code_s2[$((h*14))+:14] >> ${c}half_length_s2[$((h*4))+:4]) == 0 && ${c}half_length_s2[$((h*4))+:4] <= 14"); done
INV+=(--invariant "(${c}tot_bits_s2 >> ${c}tot_length_s2) == 0 && ${c}tot_length_s2 <= 64")
INV+=(--invariant "(${c}toa_bits_s2 >> ${c}toa_length_s2) == 0 && ${c}toa_length_s2 <= 64")
INV+=(--invariant "(${c}header_s3 >> ${c}header_length_s3) == 0 && ${c}header_length_s3 <= 24")
INV+=(--invariant "(${c}tree_s3 >> ${c}tree_length_s3) == 0 && ${c}tree_length_s3 <= 30")
INV+=(--invariant "(${c}fields_s3 >> ${c}fields_length_s3) == 0 && ${c}fields_length_s3 <= 128")
INV+=(--invariant "(${c}record_s4 >> ${c}record_length_s4) == 0 && ${c}record_length_s4 <= 182")
INV+=(--invariant "(gold_u_pack_pack_record_q >> gold_u_pack_pack_length_q) == 0")
INV+=(--invariant "(gold_u_pack_acc_q >> gold_u_pack_fill_q) == 0")
p=gold_u_pack_
INV+=(--invariant "${p}fill_onehot_q == (64'd1 << ${p}fill_q[5:0])")
INV+=(--invariant "${p}shift_fine_q == (8'd1 << ${p}fill_q[2:0]) && ${p}shift_coarse_q == (8'd1 << ${p}fill_q[5:3])")
INV+=(--invariant "!${p}pack_valid_q || ${p}pack_completes_q == ((${p}pack_length_q >= 7'd64) ? {64{1'b1}} : ~((64'd1 << (7'd64 - ${p}pack_length_q)) - 64'd1))")
INV+=(--invariant "${p}pack_length_q <= 7'd118")
INV+=(--invariant "${p}pack_last_q || (${p}pack_valid_q && ${p}pack_rest_length_q <= 7'd64 && (${p}pack_rest_q >> ${p}pack_rest_length_q) == 0 && ${p}pack_rest_completes_q == ((${p}pack_rest_length_q >= 7'd64) ? {64{1'b1}} : ~((64'd1 << (7'd64 - ${p}pack_rest_length_q)) - 64'd1)))")
python3 dv/mutants/equiv/equiv.py 5 jr_enc $ENC --depth 3 "${INV[@]}"
