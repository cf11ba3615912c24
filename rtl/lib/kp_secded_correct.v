module kp_secded_correct (
    input  wire [63:0] data_in,
    input  wire [ 7:0] syndrome,
    output wire [63:0] data_out,
    output wire        err_single,
    output wire        err_double
);

`include "kp_secded.vh"

  localparam DATA_WIDTH = 64;
  localparam CHECK_WIDTH = 8;

  wire [ DATA_WIDTH-1:0] data_flip;
  wire [CHECK_WIDTH-1:0] check_flip;

  // the syndrome names the flipped bit by its column
  genvar data_bit;
  genvar check;
  generate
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
  assign data_out   = data_in ^ data_flip;
  assign err_single = |{data_flip, check_flip};
  assign err_double = |syndrome && !err_single;

endmodule
