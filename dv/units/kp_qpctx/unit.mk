# the sweep of every entry takes most of each run, so make test runs it as a part of its own
TESTS += qpctx_kp1
qpctx_kp1.TOP := kp_admission
qpctx_kp1.SOURCES := rtl/lib/lib.f rtl/kp_admission/kp_admission.f
qpctx_kp1.MODULE := test_kp_qpctx
qpctx_kp1.PARAMS := NUM_PORTS=1
qpctx_kp1.PARTS := sweep_covers_every_entry

TESTS += qpctx_kp4
qpctx_kp4.TOP := kp_admission
qpctx_kp4.SOURCES := rtl/lib/lib.f rtl/kp_admission/kp_admission.f
qpctx_kp4.MODULE := test_kp_qpctx
qpctx_kp4.PARAMS := NUM_PORTS=4
qpctx_kp4.PARTS := sweep_covers_every_entry
