module kp_secded_syndrome (
    input  wire [71:0] code_in,
    output wire [ 7:0] syndrome
);

`include "kp_secded.vh"

  localparam DATA_WIDTH = 64;
  localparam CHECK_WIDTH = 8;

  // each check bit against the parity of the data bits its row covers
  genvar check;
  genvar data_bit;
  generate
    for (check = 0; check < CHECK_WIDTH; check = check + 1) begin : g_check
      wire [DATA_WIDTH-1:0] covered;

      for (data_bit = 0; data_bit < DATA_WIDTH; data_bit = data_bit + 1) begin : g_bit
        localparam [CHECK_WIDTH-1:0] COLUMN = secded_column(data_bit);
        assign covered[data_bit] = COLUMN[check] && code_in[data_bit];
      end

      assign syndrome[check] = (^covered) ^ code_in[DATA_WIDTH+check];
    end
  endgenerate

endmodule
