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

  // ready after the first clock out of reset
  // the skid buffer shows ready while it is held in reset, so a return offered
  // then would be lost
  reg sc_cr_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_cr_live_q <= 1'b0;
    end else begin
      sc_cr_live_q <= 1'b1;
    end
  end

  kp_skid #(
    .WIDTH(KP_CR_W)
  ) u_skid (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(cr_tvalid && sc_cr_live_q && !cs_qstopped),
    .in_ready(sc_cr_skid_ready),
    .in_data(cr_tdata),
    .out_valid(sc_cr_valid),
    .out_ready(qc_cr_ready),
    .out_data(sc_cr_data)
  );

  assign cr_tready = sc_cr_live_q && sc_cr_skid_ready && !cs_qstopped;

endmodule
