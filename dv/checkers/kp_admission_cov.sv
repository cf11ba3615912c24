module kp_admission_cov #(
    parameter int NQ = 8,
    parameter int HE_W = 79,
    parameter int PORT_LSB = 0,
    parameter int PRIO_LSB = 2
) (
    input logic clk,
    input logic rst_n,
    input logic qc_overrun,
    input logic [HE_W-1:0] pa_he_data,
    input logic [NQ-1:0] cs_lossless_mask
);

  localparam int PRIOS = 8;

  int qid;
  assign qid = int'(pa_he_data[PORT_LSB+:2]) * PRIOS + int'(pa_he_data[PRIO_LSB+:3]);

  covergroup cg_overrun with function sample (bit lossless);
    cp_kind: coverpoint lossless {
      bins lossy = {1'b0};
      bins lossless = {1'b1};
    }
  endgroup

  cg_overrun u_overrun = new();

  always @(posedge clk) begin
    if (rst_n && qc_overrun) u_overrun.sample(cs_lossless_mask[qid%NQ]);
  end

endmodule

bind kp_admission kp_admission_cov #(
    .NQ(NQ),
    .HE_W(KP_HE_W),
    .PORT_LSB(KP_HE_PORT_LSB),
    .PRIO_LSB(KP_HE_PRIO_LSB)
) u_cov (
    .clk(clk),
    .rst_n(rst_n),
    .qc_overrun(qc_overrun),
    .pa_he_data(pa_he_data),
    .cs_lossless_mask(cs_lossless_mask)
);
