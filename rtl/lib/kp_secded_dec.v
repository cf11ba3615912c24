module kp_secded_dec (
    input  wire [71:0] code_in,
    output wire [63:0] data_out,
    output wire        err_single,
    output wire        err_double
);

`include "kp_secded.vh"

  localparam DATA_WIDTH = 64;
  localparam CHECK_WIDTH = 8;

  wire [CHECK_WIDTH-1:0] syndrome;
  wire [ DATA_WIDTH-1:0] data_flip;
  wire [CHECK_WIDTH-1:0] check_flip;

  genvar data_bit;
  genvar check;
  generate
    // syndrome
    for (check = 0; check < CHECK_WIDTH; check = check + 1) begin : g_syndrome
      wire [DATA_WIDTH-1:0] covered;

      for (data_bit = 0; data_bit < DATA_WIDTH; data_bit = data_bit + 1) begin : g_bit
        localparam [CHECK_WIDTH-1:0] COLUMN = secded_column(data_bit);
        assign covered[data_bit] = COLUMN[check] && code_in[data_bit];
      end

      assign syndrome[check] = (^covered) ^ code_in[DATA_WIDTH+check];
    end

    // column match
    for (data_bit = 0; data_bit < DATA_WIDTH; data_bit = data_bit + 1) begin : g_data
      localparam [CHECK_WIDTH-1:0] COLUMN = secded_column(data_bit);
      assign data_flip[data_bit] = (syndrome == COLUMN);
    end

    for (check = 0; check < CHECK_WIDTH; check = check + 1) begin : g_check
      localparam [CHECK_WIDTH-1:0] COLUMN = 1 << check;
      assign check_flip[check] = (syndrome == COLUMN);
    end
  endgenerate

  // a nonzero syndrome that matches no column is uncorrectable
  assign data_out   = code_in[DATA_WIDTH-1:0] ^ data_flip;
  assign err_single = |{data_flip, check_flip};
  assign err_double = |syndrome && !err_single;

endmodule
