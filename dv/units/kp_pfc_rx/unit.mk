TESTS += pfc_rx_kp1 pfc_rx_kp4

pfc_rx_kp1.TOP := kp_pfc_rx
pfc_rx_kp1.SOURCES := rtl/lib/lib.f rtl/kp_pfc_rx/kp_pfc_rx.f
pfc_rx_kp1.MODULE := test_kp_pfc_rx
pfc_rx_kp1.PARAMS := NUM_PORTS=1

pfc_rx_kp4.TOP := kp_pfc_rx
pfc_rx_kp4.SOURCES := rtl/lib/lib.f rtl/kp_pfc_rx/kp_pfc_rx.f
pfc_rx_kp4.MODULE := test_kp_pfc_rx
pfc_rx_kp4.PARAMS := NUM_PORTS=4
