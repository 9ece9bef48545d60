# Region trigger matching and slot rows: staging rows, compressor and latency buffer of one
# region with four entries and six slot rows, with ToA on or off, at every latency from 0 to 1,023.
# prove: full proof by 2-induction, including that a region done with the read of a tag holds
#   no triggered row or entry of it until the tag is triggered again, and that every slot row is
#   held by at most one entry and released once when its entry is freed.
# order: full proof by 2-induction, with three entries and four slot rows, that a started entry
#   comes first in its tag, so that the priority the read order gives it never decides, under the
#   rules of the system on triggers and reads that the harness then assumes. The properties of
#   prove hold there too, as this task only adds assumptions, so it takes them as assumptions.
# cover: reaches a legal expiry at latency 0 in BC 14, the last beat of a four-row entry in BC 7,
#   and a row dropped for want of slot rows with every slot row held in BC 5.

[tasks]
prove
cover
order

[options]
prove: mode prove
prove: depth 2
order: mode prove
order: depth 2
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
~order: read_slang jr_pkg.sv jr_pix_region_pkg.sv jr_region_staging.sv jr_region_compress.sv jr_region_lbuf.sv tb_pix_region_formal.sv --top tb_pix_region_formal
order: read_slang jr_pkg.sv jr_pix_region_pkg.sv jr_region_staging.sv jr_region_compress.sv jr_region_lbuf.sv tb_pix_region_formal.sv --top tb_pix_region_formal -G ORDER_RULES=1 -G NUM_ENTRIES=3 -G NUM_SLOT_ROWS=4
prep -top tb_pix_region_formal
async2sync
order: chformal -assert2assume t:$assert n:g_order.* %d

[files]
../../../rtl/pkg/jr_pkg.sv
../../../rtl/matrix/jr_pix_region_pkg.sv
../../../rtl/matrix/jr_region_staging.sv
../../../rtl/matrix/jr_region_compress.sv
../../../rtl/matrix/jr_region_lbuf.sv
tb_pix_region_formal.sv
