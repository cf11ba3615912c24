rtl/kp_pfc/kp_pfc.v
rtl/kp_pfc/kp_pfc_port.v
rtl/kp_pfc/kp_pfc_tx.v
