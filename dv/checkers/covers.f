+incdir+dv/checkers
dv/checkers/kp_admit_cov.sv
dv/checkers/kp_admission_cov.sv
dv/checkers/kp_qpctx_cov.sv
dv/checkers/kp_ecn_rewrite_cov.sv
dv/checkers/kp_pfc_port_cov.sv
dv/checkers/kp_top_cov.sv
dv/checkers/kp_ingress_ctrl_cov.sv
dv/checkers/kp_pfc_rx_cov.sv
dv/checkers/kp_sched_fmt_cov.sv
dv/checkers/kp_link_cov.sv
