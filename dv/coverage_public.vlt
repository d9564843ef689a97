`verilator_config

// Signals below the top level that a test reads
public_flat_rw -module "rcc_ctx_store" -var "fb_lat_valid_o"
public_flat_rw -module "rcc_ctx_store" -var "fb_lat_o"
public_flat_rw -module "rcc_wheel_l0" -var "merge_grant"
public_flat_rw -module "rcc_csr_count" -var "low_q"
public_flat_rw -module "rcc_csr_count" -var "high_q"
public_flat_rw -module "rcc_csr_count" -var "carry_q"
public_flat_rw -module "rcc_csr_count" -var "rd_valid_i"
public_flat_rw -module "rcc_csr_count" -var "rd_addr_i"
public_flat_rw -module "rcc_wheel_l1" -var "due_start"
public_flat_rw -module "rcc_wheel_l1" -var "next_slot_q"
public_flat_rw -module "rcc_wheel_l1_walk" -var "issue_valid"
public_flat_rw -module "rcc_wheel_l1_walk" -var "issue_flow"
