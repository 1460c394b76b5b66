`verilator_config

// the issue from the input skids, which the testbench times the outputs against
public_flat_rd -module "egb_engine" -var "fc_skid_valid"
public_flat_rd -module "egb_engine" -var "fc_skid_take"
public_flat_rd -module "egb_engine" -var "fetch_skid_valid"
public_flat_rd -module "egb_engine" -var "fetch_skid_take"
public_flat_rd -module "egb_engine" -var "fetch_skid_drop"
