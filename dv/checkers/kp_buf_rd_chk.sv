module kp_buf_rd_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        lk_rd_valid,
    input logic        bf_rd_ready,
    input logic        bf_rd_fire,
    input logic [13:0] bf_rd_cell,
    input logic [ 5:0] bf_rd_rl,
    input logic        bf_rq_valid_q,
    input logic        bf_rq_waited_q,
    input logic        bf_wr_conflict
);

  // one-entry stage handshake
  a_ready_rule :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) bf_rd_ready == (!bf_rq_valid_q || bf_rd_fire));

  a_fire_valid :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) bf_rd_fire |-> bf_rq_valid_q);

  a_take_fills :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) lk_rd_valid && bf_rd_ready |=> bf_rq_valid_q);

  a_idle_empties :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) !lk_rd_valid && bf_rd_ready |=> !bf_rq_valid_q);

  // a waiting request holds
  a_wait_stable :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) bf_rq_valid_q && !bf_rd_fire |=> $stable(
      bf_rd_cell
  ) && $stable(
      bf_rd_rl
  ));

  a_wait_cause :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) bf_rq_valid_q && !bf_rd_fire |-> bf_wr_conflict);

  a_waited_flag :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) bf_rq_waited_q == $past(
      bf_rq_valid_q && !bf_rd_fire
  ));

endmodule

bind kp_buf_rd kp_buf_rd_chk u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .lk_rd_valid   (lk_rd_valid),
    .bf_rd_ready   (bf_rd_ready),
    .bf_rd_fire    (bf_rd_fire),
    .bf_rd_cell    (bf_rd_cell),
    .bf_rd_rl      (bf_rd_rl),
    .bf_rq_valid_q (bf_rq_valid_q),
    .bf_rq_waited_q(bf_rq_waited_q),
    .bf_wr_conflict(bf_wr_conflict)
);
