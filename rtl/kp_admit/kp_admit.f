+incdir+rtl/kp_admit
rtl/kp_admit/kp_admit_queue.v
rtl/kp_admit/kp_admit_decide.v
rtl/kp_admit/kp_admit.v
