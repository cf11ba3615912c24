module kp_csr_regs_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        commit,
    input logic        cs_qp_req_valid,
    input logic        cs_qp_req_write,
    input logic [11:0] cs_qp_req_idx,
    input logic [63:0] cs_qp_req_data,
    input logic        qc_reg_ready,
    input logic        qp_busy,
    input logic [14:0] shared_pool_sh_q,
    input logic [14:0] cs_shared_pool,
    input logic [14:0] qp_ecn_min_sh_q,
    input logic [14:0] cs_qp_ecn_min
);

  // the qp request is a valid held until ready, with its fields stable
  a_qp_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) cs_qp_req_valid && !qc_reg_ready |=> cs_qp_req_valid);

  a_qp_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n) cs_qp_req_valid && !qc_reg_ready |=> $stable(
      cs_qp_req_write
  ) && $stable(
      cs_qp_req_idx
  ) && $stable(
      cs_qp_req_data
  ));

  a_qp_req_busy :
  assert property (@(posedge clk) disable iff (!rst_n) cs_qp_req_valid |-> qp_busy);

  a_qp_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) qp_busy && $past(
      qp_busy
  ) |-> $stable(
      cs_qp_req_data
  ));

  // commit copies the shadow in one cycle, and the active set moves at no other time
  a_commit_copies :
  assert property (@(posedge clk) disable iff (!rst_n) commit |=> (cs_shared_pool == $past(
      shared_pool_sh_q
  )) && (cs_qp_ecn_min == $past(
      qp_ecn_min_sh_q
  )));

  a_active_still :
  assert property (@(posedge clk) disable iff (!rst_n) !commit |=> $stable(
      cs_shared_pool
  ) && $stable(
      cs_qp_ecn_min
  ));

endmodule

bind kp_csr_regs kp_csr_regs_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .commit(commit),
    .cs_qp_req_valid(cs_qp_req_valid),
    .cs_qp_req_write(cs_qp_req_write),
    .cs_qp_req_idx(cs_qp_req_idx),
    .cs_qp_req_data(cs_qp_req_data),
    .qc_reg_ready(qc_reg_ready),
    .qp_busy(qp_busy),
    .shared_pool_sh_q(shared_pool_sh_q),
    .cs_shared_pool(cs_shared_pool),
    .qp_ecn_min_sh_q(qp_ecn_min_sh_q),
    .cs_qp_ecn_min(cs_qp_ecn_min)
);
