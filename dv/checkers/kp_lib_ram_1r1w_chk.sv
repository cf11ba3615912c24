module kp_lib_ram_1r1w_chk #(
    parameter int DEPTH = 128
) (
    input logic                     clk,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr
);

  // the wrapper has no reset, so these checks run from the first edge
  a_wr_addr_known :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr));

  a_rd_addr_known :
  assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr));

endmodule

bind kp_ram_1r1w kp_lib_ram_1r1w_chk #(
    .DEPTH(DEPTH)
) u_chk (
    .clk    (clk),
    .wr_en  (wr_en),
    .wr_addr(wr_addr),
    .rd_en  (rd_en),
    .rd_addr(rd_addr)
);
