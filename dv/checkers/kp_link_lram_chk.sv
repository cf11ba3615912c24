module kp_link_lram_chk #(
    parameter int BUF_DEPTH = 4
) (
    input logic clk,
    input logic rst_n,
    input logic lr_wr_en,
    input logic [$clog2(BUF_DEPTH+1)-1:0] buf_next_count,
    input logic lr_walk_en,
    input logic lr_full,
    input logic drain,
    input logic [$clog2(BUF_DEPTH+1)-1:0] buf_count_q
);

  // the link buffer never overflows; when it is full the walker stays out
  a_buffer_room :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) 32'(buf_next_count) <= BUF_DEPTH);

  a_full_drains :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) lr_full && buf_count_q != '0 |-> drain);

  a_full_walker_out :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) lr_full |-> !lr_walk_en);

endmodule

bind kp_link_lram kp_link_lram_chk #(
    .BUF_DEPTH(BUF_DEPTH)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .lr_wr_en(lr_wr_en),
    .buf_next_count(buf_next_count),
    .lr_walk_en(lr_walk_en),
    .lr_full(lr_full),
    .drain(drain),
    .buf_count_q(buf_count_q)
);
