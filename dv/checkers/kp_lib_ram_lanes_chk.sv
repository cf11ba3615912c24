module kp_lib_ram_lanes_chk #(
    parameter int DEPTH = 256,
    parameter int LANES = 4
) (
    input logic                     clk,
    input logic                     wr_en,
    input logic [$clog2(DEPTH)-1:0] wr_addr,
    input logic [        LANES-1:0] wr_lanes,
    input logic                     rd_en,
    input logic [$clog2(DEPTH)-1:0] rd_addr
);

  // the wrapper has no reset, so these checks run from the first edge
  a_wr_addr_known :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_addr));

  a_rd_addr_known :
  assert property (@(posedge clk) rd_en |-> !$isunknown(rd_addr));

  a_wr_lanes_known :
  assert property (@(posedge clk) wr_en |-> !$isunknown(wr_lanes));

  // a write that selects no lane is a caller error
  a_wr_lanes_any :
  assert property (@(posedge clk) wr_en |-> |wr_lanes);

endmodule

bind kp_ram_lanes kp_lib_ram_lanes_chk #(
    .DEPTH(DEPTH),
    .LANES(LANES)
) u_chk (
    .clk     (clk),
    .wr_en   (wr_en),
    .wr_addr (wr_addr),
    .wr_lanes(wr_lanes),
    .rd_en   (rd_en),
    .rd_addr (rd_addr)
);
