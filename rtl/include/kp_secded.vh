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
