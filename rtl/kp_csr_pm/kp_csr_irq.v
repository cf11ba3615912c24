module kp_csr_irq (
    clk,
    rst_n,
    int_cause,
    int_clear,
    int_enable,
    int_status,
    irq
);

  // verilator lint_off UNUSEDPARAM
  `include "kp_stats.vh"
  // verilator lint_on UNUSEDPARAM

  input wire clk;
  input wire rst_n;
  input wire [KP_INT_COUNT-1:0] int_cause;
  input wire [KP_INT_COUNT-1:0] int_clear;
  input wire [KP_INT_COUNT-1:0] int_enable;
  output wire [KP_INT_COUNT-1:0] int_status;
  output wire irq;

  reg [KP_INT_COUNT-1:0] status_q;
  reg irq_q;

  // a cause in the cycle of its clear stays set
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= {KP_INT_COUNT{1'b0}};
      irq_q <= 1'b0;
    end else begin
      status_q <= (status_q & ~int_clear) | int_cause;
      irq_q <= |(status_q & int_enable);
    end
  end

  assign int_status = status_q;
  assign irq = irq_q;

endmodule
