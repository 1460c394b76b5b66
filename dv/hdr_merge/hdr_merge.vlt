`verilator_config

// intermediate values, which the testbench compares with the reference's trace
public_flat_rd -module "egb_hdr_merge" -var "weight_s4"
public_flat_rd -module "egb_hdr_merge" -var "pair_weight_s5"
public_flat_rd -module "egb_hdr_merge" -var "merged_luma_s7"
public_flat_rd -module "egb_hdr_merge" -var "merged_chroma_s8"
public_flat_rd -module "egb_hdr_merge" -var "curve_merge_gain_s14"
