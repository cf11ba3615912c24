TESTS += pfc_kp1 pfc_kp4

pfc_kp1.TOP := kp_pfc
pfc_kp1.SOURCES := rtl/lib/lib.f rtl/kp_pfc/kp_pfc.f
pfc_kp1.MODULE := test_kp_pfc
pfc_kp1.PARAMS := NUM_PORTS=1 MAC_W=512

pfc_kp4.TOP := kp_pfc
pfc_kp4.SOURCES := rtl/lib/lib.f rtl/kp_pfc/kp_pfc.f
pfc_kp4.MODULE := test_kp_pfc
pfc_kp4.PARAMS := NUM_PORTS=4 MAC_W=128
