rtl/kp_qpctx/kp_qpctx.v
