TOP_TESTS := frame_sizes frame_sizes_long headers backpressure errors oversize padding reset rollback qp_reinstall credit_race \
  line_rate fill credit_cells ecn regmap

TESTS += $(addprefix top_,$(TOP_TESTS))

$(foreach test,$(TOP_TESTS),$(eval top_$(test).TOP := kp_top))
$(foreach test,$(TOP_TESTS),$(eval top_$(test).SOURCES := rtl/kp1.f))
$(foreach test,$(TOP_TESTS),$(eval top_$(test).PARAMS := NUM_PORTS=1 MAC_W=512))
$(foreach test,$(TOP_TESTS),$(eval top_$(test).MODULE := test_top_$(test)))
$(foreach test,$(TOP_TESTS),$(eval top_$(test).SIGNOFF := yes))

# lossless priority with a pausing link partner; on Verilator only, because the
# partner model steps every cycle in Python and the run takes minutes
TESTS += top_pfc_partner
top_pfc_partner.TOP := kp_top
top_pfc_partner.SOURCES := rtl/kp1.f
top_pfc_partner.PARAMS := NUM_PORTS=1 MAC_W=512
top_pfc_partner.MODULE := test_top_pfc_partner

# four ports merged into the host stream
KP4_TOP_TESTS := kp4_merge

TESTS += $(addprefix top_,$(KP4_TOP_TESTS))

$(foreach test,$(KP4_TOP_TESTS),$(eval top_$(test).TOP := kp_top))
$(foreach test,$(KP4_TOP_TESTS),$(eval top_$(test).SOURCES := rtl/kp4.f))
$(foreach test,$(KP4_TOP_TESTS),$(eval top_$(test).PARAMS := NUM_PORTS=4 MAC_W=128))
$(foreach test,$(KP4_TOP_TESTS),$(eval top_$(test).MODULE := test_top_$(test)))
$(foreach test,$(KP4_TOP_TESTS),$(eval top_$(test).SIGNOFF := yes))

# line rate with short frames on both builds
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

# above line rate on four ports, on Verilator only for the same reason; the ingress accumulator
# fills, so its overflow checker is turned off
TESTS += top_kp4_rate_overload
top_kp4_rate_overload.TOP := kp_top
top_kp4_rate_overload.SOURCES := rtl/kp4.f
top_kp4_rate_overload.PARAMS := NUM_PORTS=4 MAC_W=128
top_kp4_rate_overload.DEFINES := KP_CHK_ALLOW_OVERLOAD
top_kp4_rate_overload.MODULE := test_top_kp4_rate_overload

# bounded waits with a header or drop event every cycle
WAIT_TOP_TESTS := qp_wait stat_wait

TESTS += $(addprefix top_,$(WAIT_TOP_TESTS))

$(foreach test,$(WAIT_TOP_TESTS),$(eval top_$(test).TOP := kp_top))
$(foreach test,$(WAIT_TOP_TESTS),$(eval top_$(test).SOURCES := rtl/kp1.f))
$(foreach test,$(WAIT_TOP_TESTS),$(eval top_$(test).PARAMS := NUM_PORTS=1 MAC_W=512))
$(foreach test,$(WAIT_TOP_TESTS),$(eval top_$(test).MODULE := test_top_$(test)))
$(foreach test,$(WAIT_TOP_TESTS),$(eval top_$(test).SIGNOFF := yes))
