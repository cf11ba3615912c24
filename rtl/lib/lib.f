rtl/lib/kp_clock_gate.v
rtl/lib/kp_reset_sync.v
rtl/lib/kp_sync.v
rtl/lib/kp_ram_sp.v
rtl/lib/kp_ram_1r1w.v
rtl/lib/kp_ram_lanes.v
rtl/lib/kp_entry_store.v
rtl/lib/kp_fifo.v
rtl/lib/kp_skid.v
rtl/lib/kp_secded_syndrome.v
rtl/lib/kp_secded_enc.v
rtl/lib/kp_secded_correct.v
rtl/lib/kp_secded_dec.v
