# Cell conservation in the link unit, at 2 banks of 4 rows, one port and two queues.
#
# free: one bank's free list against any pops and frees the unit can make, proved by
#   k-induction with depth 16, so it holds in every cycle without a bound.
# bmc: the whole unit, bounded. The clock gates are turned into flop enables, so one
#   step is one clock cycle, and depth 14 checks every trace of 14 cycles from reset
#   (two of them in reset). Deeper runs grow too slow to finish within the hour.
# bmc12: the same check to depth 12, which took under two minutes on a loaded machine
#   where depth 14 did not end within the hour, so that CI can run it.
# cover: the cases the bound is meant to reach (a performed read, a rollback, both in
#   one cycle, the reuse of a freed cell, a write with no free cell, the free-list ram in
#   use, a sleep after reuse, a commit and dequeue of one queue in one cycle), within
#   the same 14 cycles.
[tasks]
free
bmc unit_bmc
bmc12 unit_bmc
cover

[options]
free: mode prove
free: depth 16
unit_bmc: mode bmc
bmc: depth 14
bmc12: depth 12
cover: mode cover
cover: depth 14

[engines]
free: smtbmc boolector
unit_bmc: abc bmc3
cover: smtbmc boolector

[script]
free: read_slang -U SYNTHESIS kp_ram_sp.v kp_link_free.v kp_link_free_formal.sv --top kp_link_free_formal
free: prep -top kp_link_free_formal
free: async2sync
~free: read_slang -U SYNTHESIS -I . kp_ram_sp.v kp_entry_store.v kp_fifo.v kp_clock_gate.v kp_link_free.v kp_link_lram.v kp_link_dram.v kp_link_head.v kp_link_port.v kp_link_roll.v kp_link_rel.v kp_link_queue.v kp_link_walk.v kp_link.v kp_link_formal.sv --top kp_link_formal
~free: prep -top kp_link_formal
~free: flatten
~free: simplemap t:$logic_and t:$dlatch
~free: opt_clean
~free: formalff -declockgate
~free: async2sync
~free: prep -top kp_link_formal
unit_bmc: opt -fast
unit_bmc: techmap
unit_bmc: opt -fast
unit_bmc: setundef -anyseq

[files]
kp_link_formal.sv
kp_link_free_formal.sv
../../rtl/include/kp_params.vh
../../rtl/include/kp_cell.vh
../../rtl/include/kp_records.vh
../../rtl/lib/kp_ram_sp.v
../../rtl/lib/kp_entry_store.v
../../rtl/lib/kp_fifo.v
../../rtl/lib/kp_clock_gate.v
../../rtl/kp_link/kp_link_free.v
../../rtl/kp_link/kp_link_lram.v
../../rtl/kp_link/kp_link_dram.v
../../rtl/kp_link/kp_link_head.v
../../rtl/kp_link/kp_link_port.v
../../rtl/kp_link/kp_link_roll.v
../../rtl/kp_link/kp_link_rel.v
../../rtl/kp_link/kp_link_queue.v
../../rtl/kp_link/kp_link_walk.v
../../rtl/kp_link/kp_link.v
