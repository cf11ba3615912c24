# Cell conservation in the link unit, at 2 banks of 4 rows, one port and two queues.
#
# free: one bank's free list at 8 rows, more than its push buffer holds, against any
#   pops and frees the unit can make, proved by k-induction with depth 16, so it holds
#   in every cycle without a bound. It took 1,408 s on this machine, so CI runs
#   free_bmc, the same assertions to 16 steps from reset, and free_cover instead.
# free_cover: the free-list cases the proof is meant to reach (a spill, a refill read,
#   a spill while the head takes a row, three rows waiting, one row parked while the
#   bank is idle, a refill read with a pop and two pushes), within 16 steps.
# bmc: the whole unit, bounded. The clock gates are turned into flop enables, so one
#   step is one clock cycle, and depth 14 checks every trace of 14 cycles from reset
#   (two of them in reset). Deeper runs grow too slow to finish within the hour.
# bmc12: the same check to depth 12, which took under two minutes on a loaded machine
#   where depth 14 did not end within the hour, so that CI can run it.
# cover: the cases the bound is meant to reach (a performed read, a rollback, both in
#   one cycle, the reuse of a freed cell, a write with no free cell, a sleep after
#   reuse, a commit and dequeue of one queue in one cycle), within the same 14 cycles.
#   At 4 rows a bank the head cache holds every free row, so the free-list RAM is
#   reached only by free_cover.
[tasks]
free free_harness
free_bmc free_harness
free_cover free_harness
bmc unit_bmc
bmc12 unit_bmc
cover

[options]
free: mode prove
free: depth 16
free_bmc: mode bmc
free_bmc: depth 16
free_cover: mode cover
free_cover: depth 16
unit_bmc: mode bmc
bmc: depth 14
bmc12: depth 12
cover: mode cover
cover: depth 14

[engines]
free: smtbmc boolector
free_bmc: abc bmc3
free_cover: smtbmc boolector
unit_bmc: abc bmc3
cover: smtbmc boolector

[script]
free_harness: read_slang -U SYNTHESIS kp_ram_sp.v kp_link_free.v kp_link_free_formal.sv --top kp_link_free_formal
free_harness: prep -top kp_link_free_formal
free_harness: async2sync
~free_harness: read_slang -U SYNTHESIS -I . kp_ram_sp.v kp_ram_lanes.v kp_entry_store.v kp_fifo.v kp_clock_gate.v kp_link_free.v kp_link_lram.v kp_link_dram.v kp_link_head.v kp_link_port.v kp_link_roll.v kp_link_rel.v kp_link_queue.v kp_link_walk.v kp_link.v kp_link_formal.sv --top kp_link_formal
~free_harness: prep -top kp_link_formal
~free_harness: flatten
~free_harness: simplemap t:$logic_and t:$dlatch
~free_harness: opt_clean
~free_harness: formalff -declockgate
~free_harness: async2sync
~free_harness: prep -top kp_link_formal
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
../../rtl/lib/kp_ram_lanes.v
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
