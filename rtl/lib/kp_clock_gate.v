module kp_clock_gate (
    input  wire clk,
    input  wire gate_en,
    input  wire test_en,
    output wire gate_clk
);

`ifndef SYNTHESIS

  // enable latch, transparent while clk is low
  // the latch is the intended clock-gate model, so the latch lint is off here
  reg enable_latch;

  // verilator lint_off LATCH
  always @(clk or gate_en or test_en) begin
    if (!clk) begin
      enable_latch = gate_en || test_en;
    end
  end

  // verilator lint_on LATCH

  assign gate_clk = clk && enable_latch;

`else

  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (gate_en),
      .SE  (test_en),
      .GCLK(gate_clk)
  );

`endif

endmodule
