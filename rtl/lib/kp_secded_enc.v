module kp_secded_enc (
    input  wire [63:0] data_in,
    output wire [71:0] code_out
);

`include "kp_secded.vh"

  localparam DATA_WIDTH = 64;
  localparam CHECK_WIDTH = 8;

  genvar check;
  genvar data_bit;
  generate
    for (check = 0; check < CHECK_WIDTH; check = check + 1) begin : g_check
      wire [DATA_WIDTH-1:0] covered;

      for (data_bit = 0; data_bit < DATA_WIDTH; data_bit = data_bit + 1) begin : g_bit
        localparam [CHECK_WIDTH-1:0] COLUMN = secded_column(data_bit);
        assign covered[data_bit] = COLUMN[check] && data_in[data_bit];
      end

      assign code_out[DATA_WIDTH+check] = ^covered;
    end
  endgenerate

  assign code_out[DATA_WIDTH-1:0] = data_in;

endmodule
