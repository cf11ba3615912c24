TESTS += ingress_kp1 ingress_kp4

ingress_kp1.TOP := kp_ingress_tb
ingress_kp1.SOURCES := rtl/lib/lib.f rtl/kp_ingress/kp_ingress.f dv/units/kp_ingress/kp_ingress_tb.sv
ingress_kp1.MODULE := test_kp_ingress
ingress_kp1.PARAMS := NUM_PORTS=1 MAC_W=512

ingress_kp4.TOP := kp_ingress_tb
ingress_kp4.SOURCES := rtl/lib/lib.f rtl/kp_ingress/kp_ingress.f dv/units/kp_ingress/kp_ingress_tb.sv
ingress_kp4.MODULE := test_kp_ingress
ingress_kp4.PARAMS := NUM_PORTS=4 MAC_W=128

# four ports over the line rate
TESTS += ingress_kp4_overload
ingress_kp4_overload.TOP := kp_ingress_tb
ingress_kp4_overload.SOURCES := rtl/lib/lib.f rtl/kp_ingress/kp_ingress.f dv/units/kp_ingress/kp_ingress_tb.sv
ingress_kp4_overload.MODULE := test_kp_ingress_overload
ingress_kp4_overload.PARAMS := NUM_PORTS=4 MAC_W=128

# burst tolerance, from an empty queue, with the figures of the specification
TESTS += ingress_kp1_burst ingress_kp4_burst
ingress_kp1_burst.TOP := kp_ingress_tb
ingress_kp1_burst.SOURCES := rtl/lib/lib.f rtl/kp_ingress/kp_ingress.f dv/units/kp_ingress/kp_ingress_tb.sv
ingress_kp1_burst.MODULE := test_kp_ingress_burst
ingress_kp1_burst.PARAMS := NUM_PORTS=1 MAC_W=512

ingress_kp4_burst.TOP := kp_ingress_tb
ingress_kp4_burst.SOURCES := rtl/lib/lib.f rtl/kp_ingress/kp_ingress.f dv/units/kp_ingress/kp_ingress_tb.sv
ingress_kp4_burst.MODULE := test_kp_ingress_burst
ingress_kp4_burst.PARAMS := NUM_PORTS=4 MAC_W=128

# cell queue overflow after the first two cells, with the merge held from the testbench
TESTS += ingress_kp1_abort ingress_kp4_abort
ingress_kp1_abort.TOP := kp_ingress_tb
ingress_kp1_abort.SOURCES := rtl/lib/lib.f rtl/kp_ingress/kp_ingress.f dv/units/kp_ingress/kp_ingress_tb.sv
ingress_kp1_abort.MODULE := test_kp_ingress_abort
ingress_kp1_abort.PARAMS := NUM_PORTS=1 MAC_W=512

ingress_kp4_abort.TOP := kp_ingress_tb
ingress_kp4_abort.SOURCES := rtl/lib/lib.f rtl/kp_ingress/kp_ingress.f dv/units/kp_ingress/kp_ingress_tb.sv
ingress_kp4_abort.MODULE := test_kp_ingress_abort
ingress_kp4_abort.PARAMS := NUM_PORTS=4 MAC_W=128

# KP4 cell queues with short cells at a beat every cycle and the merge grant
# taken away and given back, and abort cells behind them
TESTS += ingress_kp4_queue
ingress_kp4_queue.TOP := kp_ingress_tb
ingress_kp4_queue.SOURCES := rtl/lib/lib.f rtl/kp_ingress/kp_ingress.f dv/units/kp_ingress/kp_ingress_tb.sv
ingress_kp4_queue.MODULE := test_kp_ingress_queue
ingress_kp4_queue.PARAMS := NUM_PORTS=4 MAC_W=128

# MAC control frames taken off the receive stream and turned into pause events
TESTS += ingress_kp1_ctrl ingress_kp4_ctrl
ingress_kp1_ctrl.TOP := kp_ingress_tb
ingress_kp1_ctrl.SOURCES := rtl/lib/lib.f rtl/kp_ingress/kp_ingress.f dv/units/kp_ingress/kp_ingress_tb.sv
ingress_kp1_ctrl.MODULE := test_kp_ingress_ctrl
ingress_kp1_ctrl.PARAMS := NUM_PORTS=1 MAC_W=512

ingress_kp4_ctrl.TOP := kp_ingress_tb
ingress_kp4_ctrl.SOURCES := rtl/lib/lib.f rtl/kp_ingress/kp_ingress.f dv/units/kp_ingress/kp_ingress_tb.sv
ingress_kp4_ctrl.MODULE := test_kp_ingress_ctrl
ingress_kp4_ctrl.PARAMS := NUM_PORTS=4 MAC_W=128
