dv/checkers/kp_sched_chk.sv
dv/checkers/kp_sched_arb_chk.sv
dv/checkers/kp_sched_fmt_chk.sv
dv/checkers/kp_sched_obuf_chk.sv
dv/checkers/kp_pfc_chk.sv
