module kp_csr_regs_chk #(
    parameter int NUM_PORTS = 1,
    parameter int NQ = 8,
    parameter int CARVE_W = 14
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    commit,
    input logic                    commit_q,
    input logic                    wr_valid,
    input logic [       NQ*15-1:0] cs_floor,
    input logic [       NQ*15-1:0] cs_floor_next,
    input logic [            14:0] shared_pool_q,
    input logic                    cs_qp_req_valid,
    input logic                    cs_qp_req_write,
    input logic [            11:0] cs_qp_req_idx,
    input logic [            63:0] cs_qp_req_data,
    input logic                    qc_reg_ready,
    input logic                    qp_busy,
    input logic [            14:0] shared_pool_sh_q,
    input logic [            14:0] cs_shared_pool,
    input logic [            14:0] qp_ecn_min_sh_q,
    input logic [            14:0] cs_qp_ecn_min,
    input logic [          NQ-1:0] pr_stuck,
    input logic [          NQ-1:0] stuck_status,
    input logic [          NQ-1:0] cs_pfc_rx_en,
    input logic [NUM_PORTS*17-1:0] cs_pfc_rx_rate,
    input logic [NUM_PORTS*16-1:0] cs_pfc_rx_limit,
    input logic [NUM_PORTS*48-1:0] cs_mac_addr,
    input logic [   NUM_PORTS-1:0] cs_mac_set,
    input logic [   NUM_PORTS-1:0] cs_telem_en,
    input logic [NUM_PORTS*CARVE_W-1:0] carve_shadow,
    input logic [NUM_PORTS*15-1:0] cs_carve
);

  // the qp request is a valid held until ready, with its fields stable
  a_qp_req_held :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) cs_qp_req_valid && !qc_reg_ready |=> cs_qp_req_valid);

  a_qp_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) cs_qp_req_valid && !qc_reg_ready |=> $stable(
      cs_qp_req_write
  ) && $stable(
      cs_qp_req_idx
  ) && $stable(
      cs_qp_req_data
  ));

  a_qp_req_busy :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) cs_qp_req_valid |-> qp_busy);

  a_qp_data_held :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) qp_busy && $past(
      qp_busy
  ) |-> $stable(
      cs_qp_req_data
  ));

  // the shadows are copied in the cycle after the COMMIT write, so no write may land then
  a_commit_quiet :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) commit |=> !wr_valid);

  a_commit_delay :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) commit_q == $past(
      commit
  ));

  // the set read in stage 1 takes the shadow in one cycle, and moves at no other time
  a_commit_copies :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) commit_q |=> (shared_pool_q == $past(
      shared_pool_sh_q
  )) && (cs_qp_ecn_min == $past(
      qp_ecn_min_sh_q
  )));

  a_active_still :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) !commit_q |=> $stable(
      shared_pool_q
  ) && $stable(
      cs_qp_ecn_min
  ) && $stable(
      cs_floor
  ) && $stable(
      cs_carve
  ));

  // the floor kept with a stage 2 operation is the floor of the next cycle,
  // and the decision stage's pool is the stage 1 pool of the cycle before,
  // so one header event reads one set in both stages
  a_floor_next :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) 1'b1 |=> cs_floor == $past(
      cs_floor_next
  ));

  a_pool_stage :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) 1'b1 |=> cs_shared_pool == $past(
      shared_pool_q
  ));

  // pause reception settings move only on a register write
  a_pfc_rx_still :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) !wr_valid |=> $stable(
      cs_pfc_rx_en
  ) && $stable(
      cs_pfc_rx_rate
  ) && $stable(
      cs_pfc_rx_limit
  ) && $stable(
      cs_telem_en
  ));

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    a_pfc_rx_rate_nonzero :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) cs_pfc_rx_rate[port*17+:17] != 17'd0);

    // the own-address flag moves with the address it describes
    // the active carve is the shadow of the commit, zero-extended to a cell count
    a_carve_copies :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) commit_q |=> cs_carve[port*15+:15] ==
        15'($past(carve_shadow[port*CARVE_W+:CARVE_W])));

    a_mac_set :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
        cs_mac_set[port] == (cs_mac_addr[port*48+:48] != 48'd0));
  end

  // a stuck pulse always lands, and a status bit moves only on its pulse or a write
  for (genvar bit_index = 0; bit_index < NQ; bit_index++) begin : g_stuck
    a_stuck_set :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) pr_stuck[bit_index] |=> stuck_status[bit_index]);

    a_stuck_rise :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) $rose(
        stuck_status[bit_index]
    ) |-> $past(
        pr_stuck[bit_index]
    ));

    a_stuck_fall :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) $fell(
        stuck_status[bit_index]
    ) |-> $past(
        wr_valid
    ) && !$past(
        pr_stuck[bit_index]
    ));
  end

endmodule

bind kp_csr_regs kp_csr_regs_chk #(
    .NUM_PORTS(NUM_PORTS),
    .NQ(NQ),
    .CARVE_W(KP_CARVE_W)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .commit(commit),
    .commit_q(commit_q),
    .wr_valid(wr_valid),
    .cs_floor(cs_floor),
    .cs_floor_next(cs_floor_next),
    .shared_pool_q(shared_pool_q),
    .cs_qp_req_valid(cs_qp_req_valid),
    .cs_qp_req_write(cs_qp_req_write),
    .cs_qp_req_idx(cs_qp_req_idx),
    .cs_qp_req_data(cs_qp_req_data),
    .qc_reg_ready(qc_reg_ready),
    .qp_busy(qp_busy),
    .shared_pool_sh_q(shared_pool_sh_q),
    .cs_shared_pool(cs_shared_pool),
    .qp_ecn_min_sh_q(qp_ecn_min_sh_q),
    .cs_qp_ecn_min(cs_qp_ecn_min),
    .pr_stuck(pr_stuck),
    .stuck_status(stuck_status),
    .cs_pfc_rx_en(cs_pfc_rx_en),
    .cs_pfc_rx_rate(cs_pfc_rx_rate),
    .cs_pfc_rx_limit(cs_pfc_rx_limit),
    .cs_mac_addr(cs_mac_addr),
    .cs_mac_set(cs_mac_set),
    .cs_telem_en(cs_telem_en),
    .carve_shadow(carve_shadow),
    .cs_carve(cs_carve)
);
