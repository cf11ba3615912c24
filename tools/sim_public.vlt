`verilator_config

// The top-level models make public only what the top-level tests reach through
// the hierarchy, because --public-flat-rw keeps Verilator from optimizing any
// signal. A test that reaches another internal must add it here.

// ports and the nets between the units
public_flat_rw -module "kp_top" -var "*"

// RAM contents, for error injection
public_flat_rw -module "kp_ram_sp" -var "mem"
public_flat_rw -module "kp_ram_1r1w" -var "mem"

// reset synchronizer stages, set at the start of a run
public_flat_rw -module "kp_reset_sync" -var "sync_q"

// statistics counters, preset below the 32-bit carry
public_flat_rw -module "kp_csr_counter" -var "count_q"

// clock-enable monitor of the power tests
public_flat_rw -module "kp_cg_monitor" -var "*"
