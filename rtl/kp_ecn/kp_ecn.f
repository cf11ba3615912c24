rtl/kp_ecn/kp_ecn.v
rtl/kp_ecn/kp_ecn_rewrite.v
