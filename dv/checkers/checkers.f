dv/checkers/kp_sched_chk.sv
dv/checkers/kp_sched_arb_chk.sv
dv/checkers/kp_sched_fmt_chk.sv
dv/checkers/kp_sched_obuf_chk.sv
dv/checkers/kp_buf_chk.sv
dv/checkers/kp_buf_wr_chk.sv
dv/checkers/kp_buf_rd_chk.sv
dv/checkers/kp_pfc_chk.sv
