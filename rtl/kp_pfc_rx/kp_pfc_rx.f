rtl/kp_pfc_rx/kp_pfc_rx.v
rtl/kp_pfc_rx/kp_pfc_rx_port.v
