module kp_ecn_rewrite_cov (
    input logic rw_clk,
    input logic rw_do_v4,
    input logic rw_do_v6,
    input logic [15:0] rw_csum_new
);

  localparam int IPV4 = 0;
  localparam int IPV4_WRAP = 1;
  localparam int IPV6 = 2;

  // the clock runs only while a cell is loaded, so every edge carries a cell
  covergroup cg_ce_rewrite with function sample (int kind);
    cp_kind: coverpoint kind {
      bins ipv4 = {IPV4};
      bins ipv4_checksum_wrap = {IPV4_WRAP};
      bins ipv6 = {IPV6};
    }
  endgroup

  cg_ce_rewrite u_rewrite = new();

  always @(posedge rw_clk) begin
    if (rw_do_v4) u_rewrite.sample(rw_csum_new == 16'h0000 ? IPV4_WRAP : IPV4);
    if (rw_do_v6) u_rewrite.sample(IPV6);
  end

endmodule

bind kp_ecn_rewrite kp_ecn_rewrite_cov u_cov (
    .rw_clk(rw_clk),
    .rw_do_v4(rw_do_v4),
    .rw_do_v6(rw_do_v6),
    .rw_csum_new(rw_csum_new)
);
