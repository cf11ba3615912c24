module kp_buf_wr_chk #(
    parameter int NUM_PORTS = 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 ig_cell_valid,
    input logic                 bf_fifo_full,
    input logic                 bf_fifo_empty,
    input logic                 bf_ws_valid_q,
    input logic                 bf_ws_load,
    input logic [          4:0] bf_fifo_count,
    input logic [        575:0] bf_ws_code_q,
    input logic [        575:0] bf_ac_code,
    input logic [         13:0] bf_ws_side_q,
    input logic [NUM_PORTS-1:0] lk_port_rej,
    input logic [          7:0] lk_fl_avail,
    input logic [          7:0] lk_bank_free_nz,
    input logic [          7:0] bf_wr_awake,
    input logic                 bf_rq_valid_s0,
    input logic [          2:0] bf_rq_bank_s0,
    input logic                 bf_rq_waited_s0,
    input logic                 bf_wr_valid,
    input logic                 bf_wr_write,
    input logic                 bf_wr_nofree,
    input logic                 bf_wr_conflict,
    input logic [          2:0] bf_wr_bank
);

  logic [2:0] wr_bank;
  logic [7:0] cand;
  logic [7:0] below;
  logic       pressure;

  assign wr_bank = bf_wr_bank;
  assign cand = bf_wr_awake & lk_fl_avail;
  assign below = (8'd1 << wr_bank) - 8'd1;
  assign pressure = bf_fifo_count >= 5'd8;

  // the cell bus has no backpressure
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) ig_cell_valid |-> !bf_fifo_full);

  // write stage holds its cell until it is consumed
  a_stage_hold :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      bf_ws_valid_q && !bf_wr_valid |=> bf_ws_valid_q && $stable(
      bf_ws_code_q
  ) && $stable(
      bf_ws_side_q
  ));

  a_stage_load :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) bf_ws_load == (!bf_ws_valid_q || bf_wr_valid));

  a_wr_valid_stage :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) bf_wr_valid |-> bf_ws_valid_q);

  a_stage_from_fifo :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) bf_fifo_empty && bf_ws_load |=> !bf_ws_valid_q);

  // the code word of a written cell reaches the banks in the next cycle
  a_access_code :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) bf_wr_write |=> bf_ac_code == $past(
      bf_ws_code_q
  ));

  // outcomes
  a_write_one_outcome :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) !(bf_wr_write && bf_wr_nofree));

  a_outcome_valid :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) (bf_wr_write || bf_wr_nofree) |-> bf_wr_valid);

  a_nofree_empty :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) bf_wr_nofree |-> lk_bank_free_nz == 8'd0);

  a_write_usable :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) bf_wr_write |-> cand[wr_bank]);

  a_rej_no_write :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      bf_ws_valid_q && lk_port_rej[(NUM_PORTS == 1) ? 0 : int'(bf_ws_side_q[1:0])] |->
      bf_wr_valid && !bf_wr_write && !bf_wr_nofree);

  // steering: lowest usable bank other than the read bank
  a_write_lowest :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      bf_wr_write && !bf_wr_conflict |-> (cand & below & ~((bf_rq_valid_s0 ? 8'd1 : 8'd0) << bf_rq_bank_s0)) == 8'd0);

  a_write_avoids_read :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      bf_wr_write && bf_rq_valid_s0 && (wr_bank == bf_rq_bank_s0) |-> bf_wr_conflict);

  a_conflict_only :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      bf_wr_conflict |-> bf_wr_write && bf_rq_valid_s0 && (!bf_rq_waited_s0 || pressure) && (wr_bank == bf_rq_bank_s0) &&
      ((cand & ~(8'd1 << bf_rq_bank_s0)) == 8'd0));

  // a read waits at most one cycle unless the fifo is half full
  a_wait_once :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) bf_rq_waited_s0 && !pressure |-> !bf_wr_conflict);

endmodule

bind kp_buf_wr kp_buf_wr_chk #(
    .NUM_PORTS(NUM_PORTS)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ig_cell_valid  (ig_cell_valid),
    .bf_fifo_full   (bf_fifo_full),
    .bf_fifo_empty  (bf_fifo_empty),
    .bf_ws_valid_q  (bf_ws_valid_q),
    .bf_ws_load     (bf_ws_load),
    .bf_fifo_count  (bf_fifo_count),
    .bf_ws_code_q   (bf_ws_code_q),
    .bf_ac_code     (bf_ac_code),
    .bf_ws_side_q   (bf_ws_side_q),
    .lk_port_rej    (lk_port_rej),
    .lk_fl_avail    (lk_fl_avail),
    .lk_bank_free_nz(lk_bank_free_nz),
    .bf_wr_awake    (bf_wr_awake),
    .bf_rq_valid_s0 (bf_rq_valid_s0),
    .bf_rq_bank_s0  (bf_rq_bank_s0),
    .bf_rq_waited_s0(bf_rq_waited_s0),
    .bf_wr_valid    (bf_wr_valid),
    .bf_wr_write    (bf_wr_write),
    .bf_wr_nofree   (bf_wr_nofree),
    .bf_wr_conflict (bf_wr_conflict),
    .bf_wr_bank     (bf_wr_cell[13:11])
);
