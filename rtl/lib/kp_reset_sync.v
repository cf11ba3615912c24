module kp_reset_sync #(
    parameter STAGES = 2
) (
    input  wire clk,
    input  wire rst_n_in,
    output wire rst_n_out
);

  // one register per stage, so the last stage alone is the released reset net
  wire [STAGES:0] chain;

  assign chain[0] = 1'b1;

  genvar i;
  generate
    for (i = 0; i < STAGES; i = i + 1) begin : g_stage
      reg sync_q;

      always @(posedge clk or negedge rst_n_in) begin
        if (!rst_n_in) begin
          sync_q <= 1'b0;
        end else begin
          sync_q <= chain[i];
        end
      end

      assign chain[i+1] = sync_q;
    end
  endgenerate

  assign rst_n_out = chain[STAGES];

endmodule
