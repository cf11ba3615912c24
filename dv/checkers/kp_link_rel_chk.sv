module kp_link_rel_chk (
    input logic clk,
    input logic rst_n,
    input logic un_push_valid,
    input logic un_push_ready,
    input logic lk_rel1_valid,
    input logic rl_busy
);

  a_unch_room :
  assert property (@(posedge clk) disable iff (!rst_n) un_push_valid |-> un_push_ready);

  a_busy_release :
  assert property (@(posedge clk) disable iff (!rst_n) lk_rel1_valid |-> rl_busy);

endmodule

bind kp_link_rel kp_link_rel_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .un_push_valid(un_push_valid),
    .un_push_ready(un_push_ready),
    .lk_rel1_valid(lk_rel1_valid),
    .rl_busy(rl_busy)
);
