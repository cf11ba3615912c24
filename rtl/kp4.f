+incdir+rtl/include
+incdir+rtl/kp_icrc
+incdir+rtl/kp_admit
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
rtl/kp_ingress/kp_ingress_port.v
rtl/kp_ingress/kp_ingress.v
rtl/kp_ingress/kp_ingress_ctrl.v
rtl/kp_parser/kp_parser_hdr.v
rtl/kp_parser/kp_parser.v
rtl/kp_icrc/kp_icrc_hdr.v
rtl/kp_icrc/kp_icrc_csum.v
rtl/kp_icrc/kp_icrc_crc.v
rtl/kp_icrc/kp_icrc.v
rtl/kp_qpctx/kp_qpctx.v
rtl/kp_admit/kp_admit_queue.v
rtl/kp_admit/kp_admit_decide.v
rtl/kp_admit/kp_admit.v
rtl/kp_ecn/kp_ecn.v
rtl/kp_ecn/kp_ecn_rewrite.v
rtl/kp_admission/kp_admission.v
rtl/kp_buf/kp_buf_fifo.v
rtl/kp_buf/kp_buf_wr.v
rtl/kp_buf/kp_buf_rd.v
rtl/kp_buf/kp_buf_out.v
rtl/kp_buf/kp_buf_sleep.v
rtl/kp_buf/kp_buf.v
rtl/kp_link/kp_link_free.v
rtl/kp_link/kp_link_lram.v
rtl/kp_link/kp_link_dram.v
rtl/kp_link/kp_link_head.v
rtl/kp_link/kp_link_port.v
rtl/kp_link/kp_link_roll.v
rtl/kp_link/kp_link_rel.v
rtl/kp_link/kp_link_queue.v
rtl/kp_link/kp_link_walk.v
rtl/kp_link/kp_link.v
rtl/kp_sched/kp_sched_arb.v
rtl/kp_sched/kp_sched_fmt.v
rtl/kp_sched/kp_sched_obuf.v
rtl/kp_sched/kp_sched_cr.v
rtl/kp_sched/kp_sched_depth.v
rtl/kp_sched/kp_sched.v
rtl/kp_pfc/kp_pfc.v
rtl/kp_pfc/kp_pfc_port.v
rtl/kp_pfc/kp_pfc_tx.v
rtl/kp_pfc_rx/kp_pfc_rx_port.v
rtl/kp_pfc_rx/kp_pfc_rx.v
rtl/kp_csr_pm/kp_csr_pm.v
rtl/kp_csr_pm/kp_csr_axil.v
rtl/kp_csr_pm/kp_csr_decode.v
rtl/kp_csr_pm/kp_csr_regs.v
rtl/kp_csr_pm/kp_csr_stats.v
rtl/kp_csr_pm/kp_csr_counter.v
rtl/kp_csr_pm/kp_csr_drop.v
rtl/kp_csr_pm/kp_csr_irq.v
rtl/kp_csr_pm/kp_csr_power.v
rtl/kp_top.v
