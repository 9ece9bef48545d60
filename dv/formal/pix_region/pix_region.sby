# Region trigger matching and slot rows: staging rows, compressor and latency buffer of one
# region with four entries and six slot rows, with ToA on or off, at every latency from 0 to 1,023.
# prove: full proof by 2-induction, including that a region done with the read of a tag holds
#   no triggered row or entry of it until the tag is triggered again, and that every slot row is
#   held by at most one entry and released once when its entry is freed.
# cover: reaches a legal expiry at latency 0 in BC 14, the last beat of a four-row entry in BC 7,
#   and a row dropped for want of slot rows with every slot row held in BC 5.

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
smtbmc bitwuzla

[script]
read_slang jr_pkg.sv jr_pix_region_pkg.sv jr_region_staging.sv jr_region_compress.sv jr_region_lbuf.sv tb_pix_region_formal.sv --top tb_pix_region_formal
prep -top tb_pix_region_formal
async2sync

[files]
../../../rtl/pkg/jr_pkg.sv
../../../rtl/matrix/jr_pix_region_pkg.sv
../../../rtl/matrix/jr_region_staging.sv
../../../rtl/matrix/jr_region_compress.sv
../../../rtl/matrix/jr_region_lbuf.sv
tb_pix_region_formal.sv
