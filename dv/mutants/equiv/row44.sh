#!/usr/bin/env bash
# Row 44: jr_region_lbuf with and without the mutant, where no two triggered entries of one tag
# hold labels exactly half the label range apart
set -euo pipefail
cd "$(dirname "$0")/../../.."
ENTRIES=${ENTRIES:-4}
SLOT_ROWS=${SLOT_ROWS:-6}
ENGINE=${ENGINE:-smtbmc bitwuzla}

# Entry fields from the top: state 2, tag 6, label 11, hitmap 16, layout 2, slot valid 4,
# four slot indices and the beat count 2
index_bits=1
while (( (1 << index_bits) < SLOT_ROWS )); do index_bits=$((index_bits + 1)); done
ENTRY_BITS=$((43 + 4 * index_bits))
STATE=$((ENTRY_BITS - 2))
TAG=$((ENTRY_BITS - 8))
LABEL=$((ENTRY_BITS - 19))

e=gold_entry_q
field() { echo "$e[$(( $1 * ENTRY_BITS + $2 ))+:$3]"; }
ASSUME=()
for i in $(seq 0 $((ENTRIES - 2))); do
  for j in $(seq $((i + 1)) $((ENTRIES - 1))); do
    ASSUME+=(--assume "!($(field $i $STATE 2) == 2'd2 && $(field $j $STATE 2) == 2'd2 && $(field $i $TAG 6) == $(field $j $TAG 6) && ($(field $i $LABEL 11) ^ $(field $j $LABEL 11)) == 11'h400)")
  done
done
python3 dv/mutants/equiv/equiv.py 44 jr_region_lbuf rtl/pkg/jr_pkg.sv rtl/matrix/jr_pix_region_pkg.sv \
  rtl/matrix/jr_region_lbuf.sv --param NUM_ENTRIES=$ENTRIES --param NUM_SLOT_ROWS=$SLOT_ROWS \
  --engine "$ENGINE" --depth 2 "${ASSUME[@]}" "$@"
