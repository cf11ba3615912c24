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

# the load, bank sleep and port gating tests check the monitor in Python every
# cycle with ports at line rate, which takes minutes, so they run on Verilator only
top_qchannel.SIGNOFF := yes
top_kp4_qchannel.SIGNOFF := yes
