module kp_csr_counter (
    clk,
    rst_n,
    inc,
    value
);

  parameter WIDTH = 64;

  input wire clk;
  input wire rst_n;
  input wire inc;
  output wire [WIDTH-1:0] value;

  wire count_clk;
  reg [WIDTH-1:0] count_q;

  kp_clock_gate u_gate (
      .clk(clk),
      .gate_en(inc),
      .test_en(1'b0),
      .gate_clk(count_clk)
  );

  always @(posedge count_clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {WIDTH{1'b0}};
    end else begin
      count_q <= count_q + 1'b1;
    end
  end

  assign value = count_q;

endmodule
