rtl/kp_csr_pm/kp_csr_pm.v
rtl/kp_csr_pm/kp_csr_axil.v
rtl/kp_csr_pm/kp_csr_decode.v
rtl/kp_csr_pm/kp_csr_regs.v
rtl/kp_csr_pm/kp_csr_stats.v
rtl/kp_csr_pm/kp_csr_counter.v
rtl/kp_csr_pm/kp_csr_drop.v
rtl/kp_csr_pm/kp_csr_irq.v
rtl/kp_csr_pm/kp_csr_power.v
