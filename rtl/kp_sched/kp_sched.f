rtl/kp_ecn/kp_ecn_rewrite.v
rtl/kp_sched/kp_sched_arb.v
rtl/kp_sched/kp_sched_fmt.v
rtl/kp_sched/kp_sched_obuf.v
rtl/kp_sched/kp_sched_cr.v
rtl/kp_sched/kp_sched_depth.v
rtl/kp_sched/kp_sched.v
