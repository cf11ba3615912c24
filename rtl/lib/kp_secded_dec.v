module kp_secded_dec (
    input  wire [71:0] code_in,
    output wire [63:0] data_out,
    output wire        err_single,
    output wire        err_double
);

  // hsiao (72,64) parity-check columns: data bits 0 to 55 take every
  // weight-3 byte in increasing order, and bits 56 to 63 take 8'h1f rotated
  // left by 0 to 7, so every check row covers exactly 26 data bits
  function [7:0] secded_column;
    input integer bit_index;
    integer found;
    integer position;
    reg [8:0] value;
    reg [3:0] ones;
    reg [7:0] base;
    begin
      secded_column = 8'h00;
      if (bit_index < 56) begin
        found = 0;
        for (value = 9'd0; value < 9'd256; value = value + 9'd1) begin
          ones = 4'd0;
          for (position = 0; position < 8; position = position + 1) begin
            ones = ones + {3'b000, value[position]};
          end
          if (ones == 4'd3) begin
            if (found == bit_index) begin
              secded_column = value[7:0];
            end
            found = found + 1;
          end
        end
      end else begin
        base = 8'h1f;
        secded_column = (base << (bit_index - 56)) | (base >> (64 - bit_index));
      end
    end
  endfunction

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
