TESTS += csr_pm_kp1 csr_pm_kp4

csr_pm_kp1.TOP := kp_csr_pm
csr_pm_kp1.SOURCES := rtl/lib/lib.f rtl/kp_csr_pm/kp_csr_pm.f
csr_pm_kp1.MODULE := test_kp_csr_pm test_kp_csr_pm_lanes test_kp_csr_pm_drop test_kp_csr_pm_pfc_rx test_kp_csr_pm_telem test_kp_csr_pm_carve
csr_pm_kp1.PARAMS := NUM_PORTS=1

csr_pm_kp4.TOP := kp_csr_pm
csr_pm_kp4.SOURCES := rtl/lib/lib.f rtl/kp_csr_pm/kp_csr_pm.f
csr_pm_kp4.MODULE := test_kp_csr_pm test_kp_csr_pm_lanes test_kp_csr_pm_drop test_kp_csr_pm_pfc_rx test_kp_csr_pm_telem test_kp_csr_pm_carve
csr_pm_kp4.PARAMS := NUM_PORTS=4
