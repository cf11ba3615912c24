+incdir+dv/checkers
dv/checkers/kp_cg_pkg.sv
dv/checkers/kp_scan_pkg.sv
dv/checkers/kp_sched_chk.sv
dv/checkers/kp_sched_arb_chk.sv
dv/checkers/kp_sched_fmt_chk.sv
dv/checkers/kp_sched_obuf_chk.sv
dv/checkers/kp_sched_depth_chk.sv
dv/checkers/kp_buf_chk.sv
dv/checkers/kp_buf_wr_chk.sv
dv/checkers/kp_buf_rd_chk.sv
dv/checkers/kp_pfc_chk.sv
dv/checkers/kp_admission_chk.sv
dv/checkers/kp_qpctx_chk.sv
dv/checkers/kp_admit_chk.sv
dv/checkers/kp_ecn_chk.sv
dv/checkers/kp_ingress_chk.sv
dv/checkers/kp_ingress_port_chk.sv
dv/checkers/kp_parser_chk.sv
dv/checkers/kp_icrc_chk.sv
dv/checkers/kp_link_chk.sv
dv/checkers/kp_link_free_chk.sv
dv/checkers/kp_link_head_chk.sv
dv/checkers/kp_link_port_chk.sv
dv/checkers/kp_link_lram_chk.sv
dv/checkers/kp_link_dram_chk.sv
dv/checkers/kp_link_queue_chk.sv
dv/checkers/kp_link_roll_chk.sv
dv/checkers/kp_link_rel_chk.sv
dv/checkers/kp_link_walk_chk.sv
dv/checkers/kp_csr_axil_chk.sv
dv/checkers/kp_csr_drop_chk.sv
dv/checkers/kp_csr_regs_chk.sv
dv/checkers/kp_csr_stats_chk.sv
dv/checkers/kp_csr_power_chk.sv
dv/checkers/kp_buf_fifo_chk.sv
dv/checkers/kp_cg_gate_chk.sv
dv/checkers/kp_scan_watch.sv
dv/checkers/kp_ingress_ctrl_chk.sv
dv/checkers/kp_pfc_rx_chk.sv
