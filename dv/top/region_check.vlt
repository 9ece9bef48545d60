`verilator_config
// Public for the end-of-test region check of the top-level harness
public_flat_rd -module "jr_pix_region_chk" -var "chk_triggered_count"
public_flat_rd -module "jr_pix_region_chk" -var "chk_slot_rows_used"
