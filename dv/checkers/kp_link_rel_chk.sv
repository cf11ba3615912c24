module kp_link_rel_chk #(
    parameter int CC_W = 8,
    parameter int QID_W = 5
) (
    input logic             clk,
    input logic             rst_n,
    input logic             rl_add_valid,
    input logic [CC_W-1:0]  rl_add_cells,
    input logic [QID_W-1:0] rl_add_qid,
    input logic             rl_add_carve,
    input logic             un_push_valid,
    input logic             un_push_ready,
    input logic             lk_rel1_valid,
    input logic [CC_W-1:0]  lk_rel1_cells,
    input logic [QID_W-1:0] lk_rel1_qid,
    input logic             lk_rel1_carve,
    input logic             rl_busy
);

  a_unch_room :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) un_push_valid |-> un_push_ready);

  a_busy_release :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) lk_rel1_valid |-> rl_busy);

  // a counted release carries at least one cell and leaves one cycle later
  a_add_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) rl_add_valid |-> rl_add_cells != '0);

  a_release_follows_add :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      rl_add_valid |=> lk_rel1_valid && (lk_rel1_cells == $past(rl_add_cells)) &&
      (lk_rel1_qid == $past(rl_add_qid)) && (lk_rel1_carve == $past(rl_add_carve)));

endmodule

bind kp_link_rel kp_link_rel_chk #(
    .CC_W(CC_W),
    .QID_W(KP_QID_W)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rl_add_valid (rl_add_valid),
    .rl_add_cells (rl_add_cells),
    .rl_add_qid   (rl_add_qid),
    .rl_add_carve (rl_add_carve),
    .un_push_valid(un_push_valid),
    .un_push_ready(un_push_ready),
    .lk_rel1_valid(lk_rel1_valid),
    .lk_rel1_cells(lk_rel1_cells),
    .lk_rel1_qid  (lk_rel1_qid),
    .lk_rel1_carve(lk_rel1_carve),
    .rl_busy      (rl_busy)
);
