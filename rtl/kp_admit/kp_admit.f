rtl/kp_admit/kp_admit.v
