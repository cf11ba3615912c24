rtl/kp_qpctx/kp_qpctx.v
+incdir+rtl/kp_admit
rtl/kp_admit/kp_admit_queue.v
rtl/kp_admit/kp_admit_decide.v
rtl/kp_admit/kp_admit.v
rtl/kp_ecn/kp_ecn.v
rtl/kp_admission/kp_admission.v
