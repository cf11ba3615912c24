TOP_TESTS := frame_sizes headers backpressure errors oversize padding reset rollback qp_reinstall credit_race \
  line_rate fill credit_cells ecn regmap

TESTS += $(addprefix top_,$(TOP_TESTS))

$(foreach test,$(TOP_TESTS),$(eval top_$(test).TOP := kp_top))
$(foreach test,$(TOP_TESTS),$(eval top_$(test).SOURCES := rtl/kp1.f))
$(foreach test,$(TOP_TESTS),$(eval top_$(test).PARAMS := NUM_PORTS=1 MAC_W=512))
$(foreach test,$(TOP_TESTS),$(eval top_$(test).MODULE := test_top_$(test)))
$(foreach test,$(TOP_TESTS),$(eval top_$(test).SIGNOFF := yes))
