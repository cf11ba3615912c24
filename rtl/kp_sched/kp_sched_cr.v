module kp_sched_cr (
  clk,
  rst_n,
  cs_qstopped,
  cr_tdata,
  cr_tvalid,
  cr_tready,
  sc_cr_valid,
  sc_cr_data,
  qc_cr_ready
);

  // verilator lint_off UNUSEDPARAM
`include "kp_params.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire cs_qstopped;
  input wire [KP_CR_W-1:0] cr_tdata;
  input wire cr_tvalid;
  output wire cr_tready;
  output wire sc_cr_valid;
  output wire [KP_CR_W-1:0] sc_cr_data;
  input wire qc_cr_ready;

  wire sc_cr_skid_ready;

  kp_skid #(
    .WIDTH(KP_CR_W)
  ) u_skid (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(cr_tvalid && !cs_qstopped),
    .in_ready(sc_cr_skid_ready),
    .in_data(cr_tdata),
    .out_valid(sc_cr_valid),
    .out_ready(qc_cr_ready),
    .out_data(sc_cr_data)
  );

  assign cr_tready = sc_cr_skid_ready && !cs_qstopped;

endmodule
