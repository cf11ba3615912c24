TOP_TESTS := frame_sizes frame_sizes_long headers backpressure errors oversize padding reset rollback qp_reinstall credit_race \
  line_rate fill credit_cells ecn regmap

TESTS += $(addprefix top_,$(TOP_TESTS))

$(foreach test,$(TOP_TESTS),$(eval top_$(test).TOP := kp_top))
$(foreach test,$(TOP_TESTS),$(eval top_$(test).SOURCES := rtl/kp1.f))
$(foreach test,$(TOP_TESTS),$(eval top_$(test).PARAMS := NUM_PORTS=1 MAC_W=512))
$(foreach test,$(TOP_TESTS),$(eval top_$(test).MODULE := test_top_$(test)))

# four ports merged into the host stream
KP4_TOP_TESTS := kp4_merge

TESTS += $(addprefix top_,$(KP4_TOP_TESTS))

$(foreach test,$(KP4_TOP_TESTS),$(eval top_$(test).TOP := kp_top))
$(foreach test,$(KP4_TOP_TESTS),$(eval top_$(test).SOURCES := rtl/kp4.f))
$(foreach test,$(KP4_TOP_TESTS),$(eval top_$(test).PARAMS := NUM_PORTS=4 MAC_W=128))
$(foreach test,$(KP4_TOP_TESTS),$(eval top_$(test).MODULE := test_top_$(test)))

# lossless priorities with a pausing link partner; on Verilator only, because the
# partner model and the checks step every cycle in Python and a run takes minutes
PFC_TESTS := pfc_partner pfc_partner_long pfc_corners
PFC_KP4_TESTS := pfc_partner_kp4 pfc_partner_kp4_long pfc_corners_kp4

TESTS += $(addprefix top_,$(PFC_TESTS) $(PFC_KP4_TESTS))

$(foreach test,$(PFC_TESTS) $(PFC_KP4_TESTS),$(eval top_$(test).TOP := kp_top))
$(foreach test,$(PFC_TESTS) $(PFC_KP4_TESTS),$(eval top_$(test).MODULE := test_top_$(test)))
$(foreach test,$(PFC_TESTS),$(eval top_$(test).SOURCES := rtl/kp1.f))
$(foreach test,$(PFC_TESTS),$(eval top_$(test).PARAMS := NUM_PORTS=1 MAC_W=512))
$(foreach test,$(PFC_KP4_TESTS),$(eval top_$(test).SOURCES := rtl/kp4.f))
$(foreach test,$(PFC_KP4_TESTS),$(eval top_$(test).PARAMS := NUM_PORTS=4 MAC_W=128))

# the zero-loss partner cases again with TELEM.EN set on every port, each a case of its module that the
# declarations above leave out
TESTS += top_pfc_partner_telem top_pfc_partner_kp4_telem
top_pfc_partner_telem.TOP := kp_top
top_pfc_partner_telem.SOURCES := rtl/kp1.f
top_pfc_partner_telem.PARAMS := NUM_PORTS=1 MAC_W=512
top_pfc_partner_telem.MODULE := test_top_pfc_partner
top_pfc_partner_kp4_telem.TOP := kp_top
top_pfc_partner_kp4_telem.SOURCES := rtl/kp4.f
top_pfc_partner_kp4_telem.PARAMS := NUM_PORTS=4 MAC_W=128
top_pfc_partner_kp4_telem.MODULE := test_top_pfc_partner_kp4
top_pfc_partner.FILTER.verilator := ^(?!.*[.]lossless_partner_zero_loss_telem\b)
top_pfc_partner_kp4.FILTER.verilator := ^(?!.*[.]lossless_partner_zero_loss_telem\b)
top_pfc_partner_telem.FILTER.verilator := [.]lossless_partner_zero_loss_telem\b
top_pfc_partner_kp4_telem.FILTER.verilator := [.]lossless_partner_zero_loss_telem\b

# a frame decided at each cycle around a lossless queue's exit from XOFF, on both builds, on Verilator only
TESTS += top_pfc_toggle top_pfc_toggle_kp4
top_pfc_toggle.TOP := kp_top
top_pfc_toggle.SOURCES := rtl/kp1.f
top_pfc_toggle.PARAMS := NUM_PORTS=1 MAC_W=512
top_pfc_toggle.MODULE := test_top_pfc_toggle
top_pfc_toggle_kp4.TOP := kp_top
top_pfc_toggle_kp4.SOURCES := rtl/kp4.f
top_pfc_toggle_kp4.PARAMS := NUM_PORTS=4 MAC_W=128
top_pfc_toggle_kp4.MODULE := test_top_pfc_toggle

# four-port runs at the depth of the single-port tests, every port loaded at once
KP4_PORT_TESTS := kp4_headers kp4_errors kp4_buffer kp4_ecn kp4_ports kp4_cells

TESTS += $(addprefix top_,$(KP4_PORT_TESTS))

$(foreach test,$(KP4_PORT_TESTS),$(eval top_$(test).TOP := kp_top))
$(foreach test,$(KP4_PORT_TESTS),$(eval top_$(test).SOURCES := rtl/kp4.f))
$(foreach test,$(KP4_PORT_TESTS),$(eval top_$(test).PARAMS := NUM_PORTS=4 MAC_W=128))
$(foreach test,$(KP4_PORT_TESTS),$(eval top_$(test).MODULE := test_top_$(test)))

# the register set, interrupts, shadowed commits alone and among admission decisions, the CE checksum, error
# injection and the directed telemetry cases, on both builds
BOTH_BUILD_TESTS := registers interrupts commit commit_meet ce_wrap ecc telem

TESTS += $(addprefix top_,$(BOTH_BUILD_TESTS)) $(addprefix top_kp4_,$(BOTH_BUILD_TESTS))

$(foreach test,$(BOTH_BUILD_TESTS),$(eval top_$(test).TOP := kp_top))
$(foreach test,$(BOTH_BUILD_TESTS),$(eval top_$(test).SOURCES := rtl/kp1.f))
$(foreach test,$(BOTH_BUILD_TESTS),$(eval top_$(test).PARAMS := NUM_PORTS=1 MAC_W=512))
$(foreach test,$(BOTH_BUILD_TESTS),$(eval top_$(test).MODULE := test_top_$(test)))
$(foreach test,$(BOTH_BUILD_TESTS),$(eval top_kp4_$(test).TOP := kp_top))
$(foreach test,$(BOTH_BUILD_TESTS),$(eval top_kp4_$(test).SOURCES := rtl/kp4.f))
$(foreach test,$(BOTH_BUILD_TESTS),$(eval top_kp4_$(test).PARAMS := NUM_PORTS=4 MAC_W=128))
$(foreach test,$(BOTH_BUILD_TESTS),$(eval top_kp4_$(test).MODULE := test_top_$(test)))

# parity errors are injected into the pointer memories on purpose
top_ecc.DEFINES := KP_CHK_ALLOW_PARITY
top_kp4_ecc.DEFINES := KP_CHK_ALLOW_PARITY
# line rate with short frames on both builds, the one traffic test of each build that
# also runs on the sign-off simulator
RATE_TOP_TESTS := rate
KP4_RATE_TOP_TESTS := kp4_rate

# Line rate over every frame length, and the same mix above it, run on Verilator only, because the
# paced MAC driver steps every port in Python each cycle and each run takes about four minutes there
RATE_TOP_TESTS_VERILATOR := rate_sweep rate_overload
KP4_RATE_TOP_TESTS_VERILATOR := kp4_rate_sweep

TESTS += $(addprefix top_,$(RATE_TOP_TESTS) $(RATE_TOP_TESTS_VERILATOR))
TESTS += $(addprefix top_,$(KP4_RATE_TOP_TESTS) $(KP4_RATE_TOP_TESTS_VERILATOR))

$(foreach test,$(RATE_TOP_TESTS) $(RATE_TOP_TESTS_VERILATOR),$(eval top_$(test).TOP := kp_top))
$(foreach test,$(RATE_TOP_TESTS) $(RATE_TOP_TESTS_VERILATOR),$(eval top_$(test).SOURCES := rtl/kp1.f))
$(foreach test,$(RATE_TOP_TESTS) $(RATE_TOP_TESTS_VERILATOR),$(eval top_$(test).PARAMS := NUM_PORTS=1 MAC_W=512))
$(foreach test,$(RATE_TOP_TESTS) $(RATE_TOP_TESTS_VERILATOR),$(eval top_$(test).MODULE := test_top_$(test)))
$(foreach test,$(RATE_TOP_TESTS),$(eval top_$(test).SIGNOFF := yes))

$(foreach test,$(KP4_RATE_TOP_TESTS) $(KP4_RATE_TOP_TESTS_VERILATOR),$(eval top_$(test).TOP := kp_top))
$(foreach test,$(KP4_RATE_TOP_TESTS) $(KP4_RATE_TOP_TESTS_VERILATOR),$(eval top_$(test).SOURCES := rtl/kp4.f))
$(foreach test,$(KP4_RATE_TOP_TESTS) $(KP4_RATE_TOP_TESTS_VERILATOR),$(eval top_$(test).PARAMS := NUM_PORTS=4 MAC_W=128))
$(foreach test,$(KP4_RATE_TOP_TESTS) $(KP4_RATE_TOP_TESTS_VERILATOR),$(eval top_$(test).MODULE := test_top_$(test)))
$(foreach test,$(KP4_RATE_TOP_TESTS),$(eval top_$(test).SIGNOFF := yes))

# the length sweeps again with TELEM.EN set on every port, each the second case of its sweep's module, which the
# sweep without trailers leaves out
TESTS += top_rate_sweep_telem top_kp4_rate_sweep_telem
top_rate_sweep_telem.TOP := kp_top
top_rate_sweep_telem.SOURCES := rtl/kp1.f
top_rate_sweep_telem.PARAMS := NUM_PORTS=1 MAC_W=512
top_rate_sweep_telem.MODULE := test_top_rate_sweep
top_kp4_rate_sweep_telem.TOP := kp_top
top_kp4_rate_sweep_telem.SOURCES := rtl/kp4.f
top_kp4_rate_sweep_telem.PARAMS := NUM_PORTS=4 MAC_W=128
top_kp4_rate_sweep_telem.MODULE := test_top_kp4_rate_sweep
top_rate_sweep.FILTER.verilator := [.]length_sweep\b
top_kp4_rate_sweep.FILTER.verilator := [.]length_sweep\b
top_rate_sweep_telem.FILTER.verilator := [.]length_sweep_telem\b
top_kp4_rate_sweep_telem.FILTER.verilator := [.]length_sweep_telem\b

# above line rate on four ports, so the cell queues overflow, on Verilator only for the same reason
TESTS += top_kp4_rate_overload
top_kp4_rate_overload.TOP := kp_top
top_kp4_rate_overload.SOURCES := rtl/kp4.f
top_kp4_rate_overload.PARAMS := NUM_PORTS=4 MAC_W=128
top_kp4_rate_overload.MODULE := test_top_kp4_rate_overload

# bounded waits with a header or drop event every cycle
WAIT_TOP_TESTS := qp_wait stat_wait

TESTS += $(addprefix top_,$(WAIT_TOP_TESTS))

$(foreach test,$(WAIT_TOP_TESTS),$(eval top_$(test).TOP := kp_top))
$(foreach test,$(WAIT_TOP_TESTS),$(eval top_$(test).SOURCES := rtl/kp1.f))
$(foreach test,$(WAIT_TOP_TESTS),$(eval top_$(test).PARAMS := NUM_PORTS=1 MAC_W=512))
$(foreach test,$(WAIT_TOP_TESTS),$(eval top_$(test).MODULE := test_top_$(test)))
# clock gating, bank sleep and the Q-Channel, on both builds
POWER_TOP_TESTS := power_load bank_sleep qchannel

TESTS += $(addprefix top_,$(POWER_TOP_TESTS)) $(addprefix top_kp4_,$(POWER_TOP_TESTS)) top_kp4_port_gating

$(foreach test,$(POWER_TOP_TESTS),$(eval top_$(test).TOP := kp_top))
$(foreach test,$(POWER_TOP_TESTS),$(eval top_$(test).SOURCES := rtl/kp1.f))
$(foreach test,$(POWER_TOP_TESTS),$(eval top_$(test).PARAMS := NUM_PORTS=1 MAC_W=512))
$(foreach test,$(POWER_TOP_TESTS),$(eval top_$(test).MODULE := test_top_$(test)))
$(foreach test,$(POWER_TOP_TESTS),$(eval top_kp4_$(test).TOP := kp_top))
$(foreach test,$(POWER_TOP_TESTS),$(eval top_kp4_$(test).SOURCES := rtl/kp4.f))
$(foreach test,$(POWER_TOP_TESTS),$(eval top_kp4_$(test).PARAMS := NUM_PORTS=4 MAC_W=128))
$(foreach test,$(POWER_TOP_TESTS),$(eval top_kp4_$(test).MODULE := test_top_$(test)))
top_kp4_port_gating.TOP := kp_top
top_kp4_port_gating.SOURCES := rtl/kp4.f
top_kp4_port_gating.PARAMS := NUM_PORTS=4 MAC_W=128
top_kp4_port_gating.MODULE := test_top_port_gating

# the tenth load and the low-occupancy sleep case again with TELEM.EN set on every port, each a case of its
# module that the declarations above leave out
POWER_TELEM_TESTS := power_load bank_sleep
TESTS += $(foreach test,$(POWER_TELEM_TESTS),top_$(test)_telem top_kp4_$(test)_telem)

$(foreach test,$(POWER_TELEM_TESTS),$(eval top_$(test)_telem.TOP := kp_top))
$(foreach test,$(POWER_TELEM_TESTS),$(eval top_$(test)_telem.SOURCES := rtl/kp1.f))
$(foreach test,$(POWER_TELEM_TESTS),$(eval top_$(test)_telem.PARAMS := NUM_PORTS=1 MAC_W=512))
$(foreach test,$(POWER_TELEM_TESTS),$(eval top_$(test)_telem.MODULE := test_top_$(test)))
$(foreach test,$(POWER_TELEM_TESTS),$(eval top_kp4_$(test)_telem.TOP := kp_top))
$(foreach test,$(POWER_TELEM_TESTS),$(eval top_kp4_$(test)_telem.SOURCES := rtl/kp4.f))
$(foreach test,$(POWER_TELEM_TESTS),$(eval top_kp4_$(test)_telem.PARAMS := NUM_PORTS=4 MAC_W=128))
$(foreach test,$(POWER_TELEM_TESTS),$(eval top_kp4_$(test)_telem.MODULE := test_top_$(test)))
top_power_load.FILTER.verilator := ^(?!.*[.]tenth_load_telem\b)
top_kp4_power_load.FILTER.verilator := ^(?!.*[.]tenth_load_telem\b)
top_power_load_telem.FILTER.verilator := [.]tenth_load_telem\b
top_kp4_power_load_telem.FILTER.verilator := [.]tenth_load_telem\b
top_bank_sleep.FILTER.verilator := ^(?!.*[.]low_occupancy_sleep_telem\b)
top_kp4_bank_sleep.FILTER.verilator := ^(?!.*[.]low_occupancy_sleep_telem\b)
top_bank_sleep_telem.FILTER.verilator := [.]low_occupancy_sleep_telem\b
top_kp4_bank_sleep_telem.FILTER.verilator := [.]low_occupancy_sleep_telem\b

# the scan enable holding every clock gate open, then a reset and checked traffic, on both builds
TESTS += top_scan top_kp4_scan
top_scan.TOP := kp_top
top_scan.SOURCES := rtl/kp1.f
top_scan.PARAMS := NUM_PORTS=1 MAC_W=512
top_scan.MODULE := test_top_scan
top_kp4_scan.TOP := kp_top
top_kp4_scan.SOURCES := rtl/kp4.f
top_kp4_scan.PARAMS := NUM_PORTS=4 MAC_W=128
top_kp4_scan.MODULE := test_top_scan

# Only the tests that measure power bind the clock-enable monitor and read its
# gate tables. Each passes the digest of the RTL it compiles, which the monitor
# compares with the digest in the table, and a failed digest reads as 0.
CG_MONITOR_TESTS := top_power_load top_bank_sleep top_kp4_power_load top_kp4_bank_sleep top_kp4_port_gating \
  top_scan top_kp4_scan top_power_load_telem top_bank_sleep_telem top_kp4_power_load_telem top_kp4_bank_sleep_telem
$(foreach test,$(CG_MONITOR_TESTS),$(eval $(test).SOURCES += dv/checkers/kp_cg_monitor.sv))
CG_LISTS := $(sort $(foreach test,$(CG_MONITOR_TESTS),$(firstword $($(test).SOURCES))))
$(foreach list,$(CG_LISTS),$(eval CG_DIGEST.$(list) := $$(or $$(shell $$(PYTHON) dv/checkers/cg_table.py --digest $(list)),0)))
$(foreach test,$(CG_MONITOR_TESTS),$(eval $(test).DEFINES += KP_CG_RTL_DIGEST=$(CG_DIGEST.$(firstword $($(test).SOURCES)))))


# admission outcomes, QP removal under rollback, the CNP FIFO and PFC on every priority,
# with the traffic of each case, or of each part of it, on one port picked in turn
COV_TOP_TESTS := cov_admission cov_qp cov_pfc cov_verdicts cov_reset cov_limits cov_thresholds cov_strobes cov_release cov_parse

TESTS += $(addprefix top_,$(COV_TOP_TESTS)) $(addprefix top_kp4_,$(COV_TOP_TESTS))

$(foreach test,$(COV_TOP_TESTS),$(eval top_$(test).TOP := kp_top))
$(foreach test,$(COV_TOP_TESTS),$(eval top_$(test).SOURCES := rtl/kp1.f))
$(foreach test,$(COV_TOP_TESTS),$(eval top_$(test).PARAMS := NUM_PORTS=1 MAC_W=512))
$(foreach test,$(COV_TOP_TESTS),$(eval top_$(test).MODULE := test_top_$(test)))
$(foreach test,$(COV_TOP_TESTS),$(eval top_kp4_$(test).TOP := kp_top))
$(foreach test,$(COV_TOP_TESTS),$(eval top_kp4_$(test).SOURCES := rtl/kp4.f))
$(foreach test,$(COV_TOP_TESTS),$(eval top_kp4_$(test).PARAMS := NUM_PORTS=4 MAC_W=128))
$(foreach test,$(COV_TOP_TESTS),$(eval top_kp4_$(test).MODULE := test_top_$(test)))

# the QP occupancy saturates after about 33,000 cells of jumbo frames, and the CNP sweep takes
# 262,144 cycles, which take minutes with the testbench stepping every cycle, so these run on Verilator only
COV_LONG_TOP_TESTS := cov_occupancy cov_sweep

TESTS += $(addprefix top_,$(COV_LONG_TOP_TESTS)) $(addprefix top_kp4_,$(COV_LONG_TOP_TESTS))

$(foreach test,$(COV_LONG_TOP_TESTS),$(eval top_$(test).TOP := kp_top))
$(foreach test,$(COV_LONG_TOP_TESTS),$(eval top_$(test).SOURCES := rtl/kp1.f))
$(foreach test,$(COV_LONG_TOP_TESTS),$(eval top_$(test).PARAMS := NUM_PORTS=1 MAC_W=512))
$(foreach test,$(COV_LONG_TOP_TESTS),$(eval top_$(test).MODULE := test_top_$(test)))
$(foreach test,$(COV_LONG_TOP_TESTS),$(eval top_kp4_$(test).TOP := kp_top))
$(foreach test,$(COV_LONG_TOP_TESTS),$(eval top_kp4_$(test).SOURCES := rtl/kp4.f))
$(foreach test,$(COV_LONG_TOP_TESTS),$(eval top_kp4_$(test).PARAMS := NUM_PORTS=4 MAC_W=128))
$(foreach test,$(COV_LONG_TOP_TESTS),$(eval top_kp4_$(test).MODULE := test_top_$(test)))

# the cap's held cells deciding a frame, on both builds, on Verilator only because the MAC driver steps
# every cycle in Python
TESTS += top_cap_held top_kp4_cap_held
top_cap_held.TOP := kp_top
top_cap_held.SOURCES := rtl/kp1.f
top_cap_held.PARAMS := NUM_PORTS=1 MAC_W=512
top_cap_held.MODULE := test_top_cap_held
top_kp4_cap_held.TOP := kp_top
top_kp4_cap_held.SOURCES := rtl/kp4.f
top_kp4_cap_held.PARAMS := NUM_PORTS=4 MAC_W=128
top_kp4_cap_held.MODULE := test_top_cap_held

# frame boundaries after a reset or an enable inside a frame with tvalid low, on both builds, and one KP4 port
# at a beat every cycle against the burst tolerance; on Verilator only for the same reason
TESTS += top_resync top_kp4_resync top_kp4_burst
top_resync.TOP := kp_top
top_resync.SOURCES := rtl/kp1.f
top_resync.PARAMS := NUM_PORTS=1 MAC_W=512
top_resync.MODULE := test_top_resync
top_kp4_resync.TOP := kp_top
top_kp4_resync.SOURCES := rtl/kp4.f
top_kp4_resync.PARAMS := NUM_PORTS=4 MAC_W=128
top_kp4_resync.MODULE := test_top_resync
top_kp4_burst.TOP := kp_top
top_kp4_burst.SOURCES := rtl/kp4.f
top_kp4_burst.PARAMS := NUM_PORTS=4 MAC_W=128
top_kp4_burst.MODULE := test_top_kp4_burst

# past the tolerance the cell queue of the fast port overflows
TESTS += top_kp4_burst_over
top_kp4_burst_over.TOP := kp_top
top_kp4_burst_over.SOURCES := rtl/kp4.f
top_kp4_burst_over.PARAMS := NUM_PORTS=4 MAC_W=128
top_kp4_burst_over.MODULE := test_top_kp4_burst_over

# frames that fail their checks among passing ones at a beat every cycle on every port, each host packet matched to
# its own frame and every other frame to a counter, on both builds, on Verilator only; each case runs as a part of
# its own, so that an assertion that ends one run leaves the other cases their runs
TESTS += top_fail_burst top_kp4_fail_burst
top_fail_burst.TOP := kp_top
top_fail_burst.SOURCES := rtl/kp1.f
top_fail_burst.PARAMS := NUM_PORTS=1 MAC_W=512
top_fail_burst.MODULE := test_top_fail_burst
top_kp4_fail_burst.TOP := kp_top
top_kp4_fail_burst.SOURCES := rtl/kp4.f
top_kp4_fail_burst.PARAMS := NUM_PORTS=4 MAC_W=128
top_kp4_fail_burst.MODULE := test_top_fail_burst
top_fail_burst.PARTS := fcs_every_frame fcs_every_short_frame every_third_failing random_failing_mix
top_kp4_fail_burst.PARTS := fcs_every_frame fcs_every_short_frame every_third_failing random_failing_mix

# a long failing frame and then short frames, nine in ten failing, in groups at a beat every cycle on every port,
# on both builds, on Verilator only
TESTS += top_fail_long top_kp4_fail_long
top_fail_long.TOP := kp_top
top_fail_long.SOURCES := rtl/kp1.f
top_fail_long.PARAMS := NUM_PORTS=1 MAC_W=512
top_fail_long.MODULE := test_top_fail_long
top_kp4_fail_long.TOP := kp_top
top_kp4_fail_long.SOURCES := rtl/kp4.f
top_kp4_fail_long.PARAMS := NUM_PORTS=4 MAC_W=128
top_kp4_fail_long.MODULE := test_top_fail_long

# cells held for failing frames, sampled over the register port against the bound of the specification while the
# host drains a backlog, on both builds, on Verilator only. The line-rate case is the first part, and the case at a
# beat every cycle runs in the last part, which takes the cases that PARTS does not name.
TESTS += top_held_bound top_kp4_held_bound
top_held_bound.TOP := kp_top
top_held_bound.SOURCES := rtl/kp1.f
top_held_bound.PARAMS := NUM_PORTS=1 MAC_W=512
top_held_bound.MODULE := test_top_held_bound
top_kp4_held_bound.TOP := kp_top
top_kp4_held_bound.SOURCES := rtl/kp4.f
top_kp4_held_bound.PARAMS := NUM_PORTS=4 MAC_W=128
top_kp4_held_bound.MODULE := test_top_held_bound
top_held_bound.PARTS := line_rate
top_kp4_held_bound.PARTS := line_rate

# minimum-size RoCEv2 frames at line rate with PFC and other control frames among them, on both builds, on
# Verilator only because the paced MAC driver and the tx_pause monitor step every cycle in Python
TESTS += top_pfc_rx_rate top_kp4_pfc_rx_rate
top_pfc_rx_rate.TOP := kp_top
top_pfc_rx_rate.SOURCES := rtl/kp1.f
top_pfc_rx_rate.PARAMS := NUM_PORTS=1 MAC_W=512
top_pfc_rx_rate.MODULE := test_top_pfc_rx_rate
top_kp4_pfc_rx_rate.TOP := kp_top
top_kp4_pfc_rx_rate.SOURCES := rtl/kp4.f
top_kp4_pfc_rx_rate.PARAMS := NUM_PORTS=4 MAC_W=128
top_kp4_pfc_rx_rate.MODULE := test_top_pfc_rx_rate

# pause reception at the system level: a port disabled or reset in mid-pause, the Q-Channel with pause timers,
# frames on every port in one cycle and enable writes around a frame, on both builds, on Verilator only
TESTS += top_pfc_rx_sys top_kp4_pfc_rx_sys
top_pfc_rx_sys.TOP := kp_top
top_pfc_rx_sys.SOURCES := rtl/kp1.f
top_pfc_rx_sys.PARAMS := NUM_PORTS=1 MAC_W=512
top_pfc_rx_sys.MODULE := test_top_pfc_rx_sys
top_kp4_pfc_rx_sys.TOP := kp_top
top_kp4_pfc_rx_sys.SOURCES := rtl/kp4.f
top_kp4_pfc_rx_sys.PARAMS := NUM_PORTS=4 MAC_W=128
top_kp4_pfc_rx_sys.MODULE := test_top_pfc_rx_sys

# pause timers against their bounds for every frame class, on both builds, on Verilator only because the MAC
# driver steps every cycle in Python; the 0xFFFF pause and the pause held at a rate of 1 run as parts of their own
TESTS += top_pfc_rx top_kp4_pfc_rx
top_pfc_rx.TOP := kp_top
top_pfc_rx.SOURCES := rtl/kp1.f
top_pfc_rx.PARAMS := NUM_PORTS=1 MAC_W=512
top_pfc_rx.MODULE := test_top_pfc_rx
top_pfc_rx.PARTS := time_max rate_two_writes_in_pause
top_kp4_pfc_rx.TOP := kp_top
top_kp4_pfc_rx.SOURCES := rtl/kp4.f
top_kp4_pfc_rx.PARAMS := NUM_PORTS=4 MAC_W=128
top_kp4_pfc_rx.MODULE := test_top_pfc_rx
top_kp4_pfc_rx.PARTS := time_max rate_two_writes_in_pause

# seeded random control and data frames on every port with PFC_RX_EN, MAC address, port enable, PFC_RX_RATE and
# PFC_RX_LIMIT writes and a reset, on both builds, on Verilator only because the MAC driver and the tx_pause
# monitor step every cycle in Python
TESTS += top_pfc_rx_random top_kp4_pfc_rx_random
top_pfc_rx_random.TOP := kp_top
top_pfc_rx_random.SOURCES := rtl/kp1.f
top_pfc_rx_random.PARAMS := NUM_PORTS=1 MAC_W=512
top_pfc_rx_random.MODULE := test_top_pfc_rx_random
top_kp4_pfc_rx_random.TOP := kp_top
top_kp4_pfc_rx_random.SOURCES := rtl/kp4.f
top_kp4_pfc_rx_random.PARAMS := NUM_PORTS=4 MAC_W=128
top_kp4_pfc_rx_random.MODULE := test_top_pfc_rx_random
top_pfc_rx_random.SEED := 11
top_kp4_pfc_rx_random.SEED := 11

# seeded random traffic of every frame kind with host stalls and TELEM writes, every trailer held to its bounds,
# on both builds, on Verilator only because the MAC driver and the host watch step every cycle in Python
TESTS += top_telem_random top_kp4_telem_random
top_telem_random.TOP := kp_top
top_telem_random.SOURCES := rtl/kp1.f
top_telem_random.PARAMS := NUM_PORTS=1 MAC_W=512
top_telem_random.MODULE := test_top_telem_random
top_telem_random.SEED := 23
top_kp4_telem_random.TOP := kp_top
top_kp4_telem_random.SOURCES := rtl/kp4.f
top_kp4_telem_random.PARAMS := NUM_PORTS=4 MAC_W=128
top_kp4_telem_random.MODULE := test_top_telem_random
top_kp4_telem_random.SEED := 23

# READ response carving against the model on both builds; the KP4 pool move and
# held-count cases run as parts of their own
TESTS += top_carve top_kp4_carve
top_carve.TOP := kp_top
top_carve.SOURCES := rtl/kp1.f
top_carve.PARAMS := NUM_PORTS=1 MAC_W=512
top_carve.MODULE := test_top_carve
top_kp4_carve.TOP := kp_top
top_kp4_carve.SOURCES := rtl/kp4.f
top_kp4_carve.PARAMS := NUM_PORTS=4 MAC_W=128
top_kp4_carve.MODULE := test_top_carve
top_kp4_carve.PARTS := pool_move held_count_sizing

# seeded random READ responses among every other frame kind with host stalls, a parked scheduling priority and
# CARVE commits in mid-traffic, the carve and pool counts read at quiet points, on both builds, on Verilator only
# because the MAC driver steps every cycle in Python
TESTS += top_carve_random top_kp4_carve_random
top_carve_random.TOP := kp_top
top_carve_random.SOURCES := rtl/kp1.f
top_carve_random.PARAMS := NUM_PORTS=1 MAC_W=512
top_carve_random.MODULE := test_top_carve_random
top_carve_random.SEED := 31
top_kp4_carve_random.TOP := kp_top
top_kp4_carve_random.SOURCES := rtl/kp4.f
top_kp4_carve_random.PARAMS := NUM_PORTS=4 MAC_W=128
top_kp4_carve_random.MODULE := test_top_carve_random
top_kp4_carve_random.SEED := 31

# the length sweeps with READ responses among the kinds and CARVE set on every port, on Verilator only
TESTS += top_rate_sweep_carve top_kp4_rate_sweep_carve
top_rate_sweep_carve.TOP := kp_top
top_rate_sweep_carve.SOURCES := rtl/kp1.f
top_rate_sweep_carve.PARAMS := NUM_PORTS=1 MAC_W=512
top_rate_sweep_carve.MODULE := test_top_rate_sweep_carve
top_kp4_rate_sweep_carve.TOP := kp_top
top_kp4_rate_sweep_carve.SOURCES := rtl/kp4.f
top_kp4_rate_sweep_carve.PARAMS := NUM_PORTS=4 MAC_W=128
top_kp4_rate_sweep_carve.MODULE := test_top_kp4_rate_sweep_carve

# the zero-loss partner cases with CARVE set and READ responses on the lossless priorities, on Verilator only
TESTS += top_pfc_partner_carve top_pfc_partner_kp4_carve
top_pfc_partner_carve.TOP := kp_top
top_pfc_partner_carve.SOURCES := rtl/kp1.f
top_pfc_partner_carve.PARAMS := NUM_PORTS=1 MAC_W=512
top_pfc_partner_carve.MODULE := test_top_pfc_partner_carve
top_pfc_partner_kp4_carve.TOP := kp_top
top_pfc_partner_kp4_carve.SOURCES := rtl/kp4.f
top_pfc_partner_kp4_carve.PARAMS := NUM_PORTS=4 MAC_W=128
top_pfc_partner_kp4_carve.MODULE := test_top_pfc_partner_kp4_carve

# the tenth load and the low-occupancy sleep case with CARVE set and READ responses in the mix, on both builds,
# with the clock-enable monitor and the digest of the RTL as the power tests above have them
POWER_CARVE_TESTS := power_load bank_sleep
TESTS += $(foreach test,$(POWER_CARVE_TESTS),top_$(test)_carve top_kp4_$(test)_carve)

$(foreach test,$(POWER_CARVE_TESTS),$(eval top_$(test)_carve.TOP := kp_top))
$(foreach test,$(POWER_CARVE_TESTS),$(eval top_$(test)_carve.SOURCES := rtl/kp1.f dv/checkers/kp_cg_monitor.sv))
$(foreach test,$(POWER_CARVE_TESTS),$(eval top_$(test)_carve.PARAMS := NUM_PORTS=1 MAC_W=512))
$(foreach test,$(POWER_CARVE_TESTS),$(eval top_$(test)_carve.MODULE := test_top_$(test)_carve))
$(foreach test,$(POWER_CARVE_TESTS),$(eval top_$(test)_carve.DEFINES := KP_CG_RTL_DIGEST=$(CG_DIGEST.rtl/kp1.f)))
$(foreach test,$(POWER_CARVE_TESTS),$(eval top_kp4_$(test)_carve.TOP := kp_top))
$(foreach test,$(POWER_CARVE_TESTS),$(eval top_kp4_$(test)_carve.SOURCES := rtl/kp4.f dv/checkers/kp_cg_monitor.sv))
$(foreach test,$(POWER_CARVE_TESTS),$(eval top_kp4_$(test)_carve.PARAMS := NUM_PORTS=4 MAC_W=128))
$(foreach test,$(POWER_CARVE_TESTS),$(eval top_kp4_$(test)_carve.MODULE := test_top_$(test)_carve))
$(foreach test,$(POWER_CARVE_TESTS),$(eval top_kp4_$(test)_carve.DEFINES := KP_CG_RTL_DIGEST=$(CG_DIGEST.rtl/kp4.f)))

# a lossless queue with FLOOR and XON at their reset value of 0 paused and drained, on both builds, on Verilator
# only because the partner model steps every cycle in Python
TESTS += top_xon_floor_zero top_kp4_xon_floor_zero
top_xon_floor_zero.TOP := kp_top
top_xon_floor_zero.SOURCES := rtl/kp1.f
top_xon_floor_zero.PARAMS := NUM_PORTS=1 MAC_W=512
top_xon_floor_zero.MODULE := test_top_xon_floor_zero
top_kp4_xon_floor_zero.TOP := kp_top
top_kp4_xon_floor_zero.SOURCES := rtl/kp4.f
top_kp4_xon_floor_zero.PARAMS := NUM_PORTS=4 MAC_W=128
top_kp4_xon_floor_zero.MODULE := test_top_xon_floor_zero

# the Q-Channel through a reset in run and in an accepted stop, and the first register read after a reset, on both
# builds
TESTS += top_qchannel_reset top_kp4_qchannel_reset
top_qchannel_reset.TOP := kp_top
top_qchannel_reset.SOURCES := rtl/kp1.f
top_qchannel_reset.PARAMS := NUM_PORTS=1 MAC_W=512
top_qchannel_reset.MODULE := test_top_qchannel_reset
top_kp4_qchannel_reset.TOP := kp_top
top_kp4_qchannel_reset.SOURCES := rtl/kp4.f
top_kp4_qchannel_reset.PARAMS := NUM_PORTS=4 MAC_W=128
top_kp4_qchannel_reset.MODULE := test_top_qchannel_reset
