module kp_sync #(
    parameter STAGES = 2,
    parameter RESET_VALUE = 1'b0
) (
    input  wire clk,
    input  wire rst_n,
    input  wire sync_in,
    output wire sync_out
);

  // one register per stage, the first one alone sees the asynchronous input
  wire [STAGES:0] chain;

  assign chain[0] = sync_in;

  genvar i;
  generate
    for (i = 0; i < STAGES; i = i + 1) begin : g_stage
      reg sync_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          sync_q <= RESET_VALUE;
        end else begin
          sync_q <= chain[i];
        end
      end

      assign chain[i+1] = sync_q;
    end
  endgenerate

  assign sync_out = chain[STAGES];

endmodule
