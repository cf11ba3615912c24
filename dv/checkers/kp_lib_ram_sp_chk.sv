module kp_lib_ram_sp_chk #(
    parameter int DEPTH = 2048
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     ram_en,
    input logic                     ram_we,
    input logic [$clog2(DEPTH)-1:0] ram_addr,
    input logic                     ram_sleep,
    input logic                     ram_awake
);

  // no access asleep or waking
  a_no_access_asleep :
  assert property (@(posedge clk) disable iff (!rst_n) ram_en |-> !ram_sleep);

  a_no_access_waking :
  assert property (@(posedge clk) disable iff (!rst_n) ram_en |-> ram_awake);

  // known controls
  a_enable_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(ram_en));

  a_access_known :
  assert property (@(posedge clk) disable iff (!rst_n) ram_en |-> !$isunknown({ram_we, ram_addr}));

endmodule

bind kp_ram_sp kp_lib_ram_sp_chk #(
    .DEPTH(DEPTH)
) u_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .ram_en   (ram_en),
    .ram_we   (ram_we),
    .ram_addr (ram_addr),
    .ram_sleep(ram_sleep),
    .ram_awake(ram_awake)
);
