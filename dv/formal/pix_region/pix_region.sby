[tasks]
prove
cover

# Bounded proof of 14 BCs from reset. At latency 0 the first untriggered entry
# may expire in BC 13, so an expiry one BC early fails inside the bound. The
# cover task reaches a legal expiry in BC 14.

[options]
prove: mode bmc
prove: depth 14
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
