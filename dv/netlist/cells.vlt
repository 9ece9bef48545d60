`verilator_config

// Let the upset test find every register copy and read its bits
public_flat_rw -module "jr_tmr_copy" -var "value_q"
public_flat_rw -module "DFFASRHQNx1_ASAP7_75t_R" -var "QN"
public_flat_rw -module "DFFASRHQNx1_ASAP7_75t_R" -var "D"

// Let the upset test force the data pin of one copy flip-flop
forceable -module "DFFASRHQNx1_ASAP7_75t_R" -var "D"

// Netlists of jr_cmd, jr_trig and jr_cfg have no parameters to override
lint_off -rule PINNOTFOUND
