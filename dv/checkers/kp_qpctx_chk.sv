module kp_qpctx_chk #(
    parameter int UN_W = 36,
    parameter int CR_W = 48,
    parameter int IDX_W = 12,
    parameter int ENTRY_W = 64
) (
    input logic               clk,
    input logic               rst_n,
    input logic               qc_init_done,
    input logic               lk_unch_valid,
    input logic [   UN_W-1:0] lk_unch_data,
    input logic               qc_unch_ready,
    input logic               sc_cr_valid,
    input logic [   CR_W-1:0] sc_cr_data,
    input logic               qc_cr_ready,
    input logic               cs_qp_req_valid,
    input logic               cs_qp_req_write,
    input logic [  IDX_W-1:0] cs_qp_req_idx,
    input logic [ENTRY_W-1:0] cs_qp_req_data,
    input logic               qc_reg_ready,
    input logic               pa_he_valid,
    input logic               qc_grant_hdr,
    input logic               qc_grant_unch,
    input logic               qc_grant_cr,
    input logic               qc_grant_reg,
    input logic               qc_grant_sweep,
    input logic [        3:0] qc_sweep_timer
);

  // requests hold until taken
  a_unch_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      lk_unch_valid && !qc_unch_ready |=> lk_unch_valid && $stable(
      lk_unch_data
  ));

  a_cr_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      sc_cr_valid && !qc_cr_ready |=> sc_cr_valid && $stable(
      sc_cr_data
  ));

  a_reg_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      cs_qp_req_valid && !qc_reg_ready |=> cs_qp_req_valid && $stable(
      cs_qp_req_write
  ) && $stable(
      cs_qp_req_idx
  ) && $stable(
      cs_qp_req_data
  ));

  // nothing enters before the clear is done
  a_no_header_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n) pa_he_valid |-> qc_init_done);

  a_no_ready_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      !qc_init_done |-> !qc_unch_ready && !qc_cr_ready && !qc_reg_ready);

  a_init_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n) qc_init_done |=> qc_init_done);

  // one operation a slot
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {qc_grant_hdr, qc_grant_unch, qc_grant_cr, qc_grant_reg, qc_grant_sweep}
  ));

  a_header_always_taken :
  assert property (@(posedge clk) disable iff (!rst_n) pa_he_valid |-> qc_grant_hdr);

  // a due sweep takes the first slot without a header event
  a_sweep_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      qc_init_done && (qc_sweep_timer == 4'd15) && !pa_he_valid |-> qc_grant_sweep);

endmodule

bind kp_qpctx kp_qpctx_chk #(
    .UN_W   (KP_UN_W),
    .CR_W   (KP_CR_W),
    .IDX_W  (KP_QP_IDX_W),
    .ENTRY_W(KP_QP_ENTRY_W)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .qc_init_done   (qc_init_done),
    .lk_unch_valid  (lk_unch_valid),
    .lk_unch_data   (lk_unch_data),
    .qc_unch_ready  (qc_unch_ready),
    .sc_cr_valid    (sc_cr_valid),
    .sc_cr_data     (sc_cr_data),
    .qc_cr_ready    (qc_cr_ready),
    .cs_qp_req_valid(cs_qp_req_valid),
    .cs_qp_req_write(cs_qp_req_write),
    .cs_qp_req_idx  (cs_qp_req_idx),
    .cs_qp_req_data (cs_qp_req_data),
    .qc_reg_ready   (qc_reg_ready),
    .pa_he_valid    (pa_he_valid),
    .qc_grant_hdr   (qc_grant_hdr),
    .qc_grant_unch  (qc_grant_unch),
    .qc_grant_cr    (qc_grant_cr),
    .qc_grant_reg   (qc_grant_reg),
    .qc_grant_sweep (qc_grant_sweep),
    .qc_sweep_timer (qc_sweep_timer)
);
