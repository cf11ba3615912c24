TESTS += admit_kp1
admit_kp1.TOP := kp_admission
admit_kp1.SOURCES := rtl/lib/lib.f rtl/kp_admission/kp_admission.f
admit_kp1.MODULE := test_kp_admit
admit_kp1.PARAMS := NUM_PORTS=1

TESTS += admit_kp4
admit_kp4.TOP := kp_admission
admit_kp4.SOURCES := rtl/lib/lib.f rtl/kp_admission/kp_admission.f
admit_kp4.MODULE := test_kp_admit
admit_kp4.PARAMS := NUM_PORTS=4
