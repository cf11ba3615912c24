rtl/kp_ingress/kp_ingress_ctrl.v
rtl/kp_ingress/kp_ingress_port.v
rtl/kp_ingress/kp_ingress.v
