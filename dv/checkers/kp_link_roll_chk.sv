module kp_link_roll_chk #(
    parameter int BANKS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic rb_job_valid,
    input logic rb_job_ready,
    input logic [7:0] rb_job_cells,
    input logic [BANKS-1:0] rb_link_en,
    input logic [BANKS-1:0] rb_link_grant,
    input logic rb_free_valid,
    input logic active_q
);

  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n) rb_job_valid |-> rb_job_ready);

  a_job_cells :
  assert property (@(posedge clk) disable iff (!rst_n) rb_job_valid |-> rb_job_cells != '0);

  a_one_link_read :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rb_link_en));

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (rb_link_grant & ~rb_link_en) == '0);

  a_free_active :
  assert property (@(posedge clk) disable iff (!rst_n) rb_free_valid |-> active_q);

endmodule

bind kp_link_roll kp_link_roll_chk #(
    .BANKS(BANKS)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rb_job_valid(rb_job_valid),
    .rb_job_ready(rb_job_ready),
    .rb_job_cells(rb_job_cells),
    .rb_link_en(rb_link_en),
    .rb_link_grant(rb_link_grant),
    .rb_free_valid(rb_free_valid),
    .active_q(active_q)
);
