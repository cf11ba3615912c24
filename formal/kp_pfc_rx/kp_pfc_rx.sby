# Pause timers of PFC reception, one port, with a quantum of two cycles or less.
# Checks the assertions of kp_pfc_rx_formal.sv for every trace length (abc pdr).
# The clock gates are turned into flop enables, so one step is one clock cycle.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -U SYNTHESIS -I . kp_clock_gate.v kp_pfc_rx_port.v kp_pfc_rx.v kp_pfc_rx_formal.sv --top kp_pfc_rx_formal
prep -top kp_pfc_rx_formal
flatten
simplemap t:$logic_and t:$dlatch
opt_clean
formalff -declockgate
async2sync
prep -top kp_pfc_rx_formal

[files]
kp_pfc_rx_formal.sv
../../rtl/include/kp_params.vh
../../rtl/include/kp_records.vh
../../rtl/lib/kp_clock_gate.v
../../rtl/kp_pfc_rx/kp_pfc_rx_port.v
../../rtl/kp_pfc_rx/kp_pfc_rx.v
