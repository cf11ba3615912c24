module kp_qpctx_chk #(
    parameter int UN_W = 36,
    parameter int CR_W = 48,
    parameter int IDX_W = 12,
    parameter int ENTRY_W = 64,
    parameter int OCC_W = 15,
    parameter int CELLS_W = 16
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
    input logic               qc_overrun,
    input logic               qc_reserved,
    input logic               qc_hdr_wait,
    input logic [        2:0] qc_hq_count,
    input logic               qc_hq_full,
    input logic               qc_valid_s2,
    input logic [        2:0] qc_op_s2,
    input logic [  IDX_W-1:0] qc_idx_s2,
    input logic [  OCC_W-1:0] qc_occ_cur_s2,
    input logic               qc_apply_s2,
    input logic               qc_install_s2,
    input logic [CELLS_W-1:0] qc_cells_s2,
    input logic               ad_admit_s2,
    input logic               ad_carve_s2
);

  localparam int OCC_MAX = (1 << OCC_W) - 1;
  localparam logic [2:0] OP_HDR = 3'd0;
  localparam logic [2:0] OP_UNCH = 3'd1;
  localparam logic [2:0] OP_CREDIT = 3'd2;
  localparam logic [2:0] OP_WRITE = 3'd4;

  // QP occupancy as cells charged minus cells returned or rolled back, with
  // the saturation and the clamp at zero, applied in pipeline order
  int occ_shadow[1 << IDX_W];
  int occ_after;

  always_comb begin
    occ_after = occ_shadow[qc_idx_s2];
    case (qc_op_s2)
      OP_HDR: if (qc_apply_s2 && ad_admit_s2 && !ad_carve_s2) occ_after = occ_after + int'(qc_cells_s2);
      OP_UNCH, OP_CREDIT: if (qc_apply_s2) occ_after = occ_after - int'(qc_cells_s2);
      OP_WRITE: if (qc_install_s2) occ_after = 0;
      default: ;
    endcase
    if (occ_after > OCC_MAX) occ_after = OCC_MAX;
    if (occ_after < 0) occ_after = 0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < (1 << IDX_W); i++) occ_shadow[i] <= 0;
    end else if (qc_valid_s2) begin
      occ_shadow[qc_idx_s2] <= occ_after;
    end
  end

  // every operation sees the occupancy left by all operations ahead of it
  a_qp_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      qc_valid_s2 |-> int'(qc_occ_cur_s2) == occ_shadow[qc_idx_s2]);

  // requests hold until taken
  a_unch_hold :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      lk_unch_valid && !qc_unch_ready |=> lk_unch_valid && $stable(
      lk_unch_data
  ));

  a_cr_hold :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      sc_cr_valid && !qc_cr_ready |=> sc_cr_valid && $stable(
      sc_cr_data
  ));

  a_reg_hold :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      cs_qp_req_valid && !qc_reg_ready |=> cs_qp_req_valid && $stable(
      cs_qp_req_write
  ) && $stable(
      cs_qp_req_idx
  ) && $stable(
      cs_qp_req_data
  ));

  // nothing enters before the clear is done
  a_no_header_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) pa_he_valid |-> qc_init_done);

  a_no_ready_in_clear :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      !qc_init_done |-> !qc_unch_ready && !qc_cr_ready && !qc_reg_ready);

  a_init_done_stays :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) qc_init_done |=> qc_init_done);

  // one operation a slot
  a_one_grant :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) $onehot0(
      {qc_grant_hdr, qc_grant_unch, qc_grant_cr, qc_grant_reg, qc_grant_sweep}
  ));

  // a waiting header event takes every slot that is not reserved, but for
  // one in two while rollbacks wait
  a_header_taken :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      qc_init_done && qc_hdr_wait && !qc_reserved && !lk_unch_valid |-> qc_grant_hdr);

  a_header_or_rollback :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      qc_init_done && qc_hdr_wait && !qc_reserved |-> qc_grant_hdr || qc_grant_unch);

  a_rollback_turn :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      qc_grant_hdr && lk_unch_valid |=> !qc_grant_hdr);

  a_header_turn :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      qc_grant_unch && !qc_reserved && qc_hdr_wait |=> qc_reserved || qc_grant_hdr || !qc_hdr_wait);

  a_reserved_served :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      qc_reserved |-> qc_grant_unch || qc_grant_cr || qc_grant_reg || qc_grant_sweep);

  // reserved slots never follow each other
  a_reserved_apart :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) qc_reserved |=> !qc_reserved);

  // the header queue holds four events, and only a full one drops
  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) qc_hq_count <= 3'd4);

  a_overrun_full :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      qc_overrun |-> pa_he_valid && qc_hq_full && !qc_grant_hdr);

  // every kind that waits is served within 64 cycles, and the sweep takes
  // exactly one entry every 64 cycles
  int unch_wait;
  int cr_wait;
  int reg_wait;
  int sweep_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unch_wait <= 0;
      cr_wait <= 0;
      reg_wait <= 0;
      sweep_gap <= 0;
    end else if (qc_init_done) begin
      unch_wait <= (lk_unch_valid && !qc_unch_ready) ? unch_wait + 1 : 0;
      cr_wait <= (sc_cr_valid && !qc_cr_ready) ? cr_wait + 1 : 0;
      reg_wait <= (cs_qp_req_valid && !qc_reg_ready) ? reg_wait + 1 : 0;
      sweep_gap <= qc_grant_sweep ? 0 : sweep_gap + 1;
    end
  end

  a_unch_bound :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) unch_wait < 64);

  a_cr_bound :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) cr_wait < 64);

  a_reg_bound :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) reg_wait < 64);

  a_sweep_bound :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) sweep_gap < 64);

endmodule

bind kp_qpctx kp_qpctx_chk #(
    .UN_W   (KP_UN_W),
    .CR_W   (KP_CR_W),
    .IDX_W  (KP_QP_IDX_W),
    .ENTRY_W(KP_QP_ENTRY_W),
    .OCC_W  (KP_QE_OCC_W),
    .CELLS_W(KP_CR_CELLS_W)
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
    .qc_overrun     (qc_overrun),
    .qc_reserved    (qc_reserved),
    .qc_hdr_wait    (qc_hdr_wait),
    .qc_hq_count    (qc_hq_count),
    .qc_hq_full     (qc_hq_full),
    .qc_valid_s2    (qc_valid_s2),
    .qc_op_s2       (qc_op_s2),
    .qc_idx_s2      (qc_idx_s2),
    .qc_occ_cur_s2  (qc_occ_cur_s2),
    .qc_apply_s2    (qc_apply_s2),
    .qc_install_s2  (qc_install_s2),
    .qc_cells_s2    (qc_cells_s2),
    .ad_admit_s2    (ad_admit_s2),
    .ad_carve_s2    (ad_carve_s2)
);
