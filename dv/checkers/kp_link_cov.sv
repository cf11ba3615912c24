module kp_link_cov (
    input logic clk,
    input logic rst_n,
    input logic lk_rel0_valid,
    input logic lk_rel0_carve,
    input logic lk_rel1_valid,
    input logic lk_rel1_carve,
    input logic res_valid,
    input logic rs_commit
);

  localparam int READ = 0;
  localparam int FAILED = 2;

  // Releases that carry the carved bit. A carved packet is a RoCEv2 frame
  // charged from its IP length, which equals its stored cells once it passes
  // the length check, so no carved surplus reaches the top and it has no bin
  // here; the link unit tests release carved surpluses.
  covergroup cg_link_carve with function sample (int kind);
    cp_release: coverpoint kind {
      bins read = {READ};
      bins failed = {FAILED};
    }
  endgroup

  cg_link_carve u_carve = new();

  // the counted release leaves one cycle after its packet is resolved
  logic commit_q;

  always @(posedge clk) begin
    if (res_valid) commit_q <= rs_commit;
    if (rst_n) begin
      if (lk_rel0_valid && lk_rel0_carve) u_carve.sample(READ);
      if (lk_rel1_valid && lk_rel1_carve && !commit_q) u_carve.sample(FAILED);
    end
  end

endmodule

bind kp_link kp_link_cov u_cov (
    .clk(clk),
    .rst_n(rst_n),
    .lk_rel0_valid(lk_rel0_valid),
    .lk_rel0_carve(lk_rel0_carve),
    .lk_rel1_valid(lk_rel1_valid),
    .lk_rel1_carve(lk_rel1_carve),
    .res_valid(res_valid),
    .rs_commit(rs_commit)
);
