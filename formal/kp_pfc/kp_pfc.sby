# Refresh bound and XOFF leave rule of the PFC generator: one port, REFRESH held at
# 6 cycles or less.
# The prove tasks check the assertions of kp_pfc_formal.sv for every trace length
# (abc pdr), one property to a task: refresh for the refresh bound with the two pause
# rules beside it, leave for the XOFF leave rule. Together the two groups took under a
# third of the time of one task that proved all four assertions at once.
# The bmc tasks check every assertion on every trace of 40 solver steps from reset.
# Every clock cycle takes two solver steps (multiclock for the clock gates), so that
# depth is 20 cycles, more than three refresh periods. The cover tasks show that
# refresh frames, storms and a leave held by a decision are reached under the
# assumptions.
[tasks]
refresh512 prove
refresh128 prove
leave512 prove
leave128 prove
bmc512 bmc all512
bmc128 bmc all128
cover512 cover all512
cover128 cover all128

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 40
cover: mode cover
cover: depth 40
multiclock on

[engines]
prove: abc pdr
bmc: smtbmc yices
cover: smtbmc boolector

[script]
all512: read_slang -U SYNTHESIS -I . -G MAC_W=512 kp_clock_gate.v kp_pfc_port.v kp_pfc_tx.v kp_pfc.v kp_pfc_formal.sv --top kp_pfc_formal
all128: read_slang -U SYNTHESIS -I . -G MAC_W=128 kp_clock_gate.v kp_pfc_port.v kp_pfc_tx.v kp_pfc.v kp_pfc_formal.sv --top kp_pfc_formal
refresh512: read_slang -U SYNTHESIS -I . -G MAC_W=512 -G CHECK_LEAVE=0 kp_clock_gate.v kp_pfc_port.v kp_pfc_tx.v kp_pfc.v kp_pfc_formal.sv --top kp_pfc_formal
refresh128: read_slang -U SYNTHESIS -I . -G MAC_W=128 -G CHECK_LEAVE=0 kp_clock_gate.v kp_pfc_port.v kp_pfc_tx.v kp_pfc.v kp_pfc_formal.sv --top kp_pfc_formal
leave512: read_slang -U SYNTHESIS -I . -G MAC_W=512 -G CHECK_REFRESH=0 kp_clock_gate.v kp_pfc_port.v kp_pfc_tx.v kp_pfc.v kp_pfc_formal.sv --top kp_pfc_formal
leave128: read_slang -U SYNTHESIS -I . -G MAC_W=128 -G CHECK_REFRESH=0 kp_clock_gate.v kp_pfc_port.v kp_pfc_tx.v kp_pfc.v kp_pfc_formal.sv --top kp_pfc_formal
prep -top kp_pfc_formal

[files]
kp_pfc_formal.sv
../../rtl/include/kp_params.vh
../../rtl/include/kp_stats.vh
../../rtl/lib/kp_clock_gate.v
../../rtl/kp_pfc/kp_pfc_port.v
../../rtl/kp_pfc/kp_pfc_tx.v
../../rtl/kp_pfc/kp_pfc.v
