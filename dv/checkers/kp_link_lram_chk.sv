module kp_link_lram_chk #(
    parameter int BUF_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic lr_wr_en,
    input logic lr_walk_en,
    input logic lr_roll_grant,
    input logic lr_full,
    input logic drain,
    input logic [$clog2(BUF_DEPTH+1)-1:0] buf_count_q
);

  // the link buffer never overflows; when it is full the walker stays out
  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      lr_wr_en && 32'(buf_count_q) == BUF_DEPTH |-> drain);

  a_full_walker_out :
  assert property (@(posedge clk) disable iff (!rst_n) lr_full |-> !lr_walk_en);

  a_walker_first :
  assert property (@(posedge clk) disable iff (!rst_n) lr_walk_en |-> !lr_roll_grant);

endmodule

bind kp_link_lram kp_link_lram_chk #(
    .BUF_DEPTH(BUF_DEPTH)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lr_wr_en(lr_wr_en),
    .lr_walk_en(lr_walk_en),
    .lr_roll_grant(lr_roll_grant),
    .lr_full(lr_full),
    .drain(drain),
    .buf_count_q(buf_count_q)
);
