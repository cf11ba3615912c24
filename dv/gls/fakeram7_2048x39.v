// The output is defined only after a read, so a write or an unknown control
// leaves it unknown, and the array starts unknown.
module fakeram7_2048x39 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [10:0] addr_in,
    input  wire [38:0] wd_in,
    output reg  [38:0] rd_out
);

  localparam DEPTH = 2048;
  localparam WIDTH = 39;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  integer index;

  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b0) begin
      rd_out <= (^addr_in === 1'bx) ? {WIDTH{1'bx}} : mem[addr_in];
    end else if (ce_in === 1'b1 && we_in === 1'b1) begin
      rd_out <= {WIDTH{1'bx}};
      if (^addr_in === 1'bx) begin
        for (index = 0; index < DEPTH; index = index + 1) begin
          mem[index] <= {WIDTH{1'bx}};
        end
      end else begin
        mem[addr_in] <= wd_in;
      end
    end else if (ce_in !== 1'b0) begin
      // unknown enable: the word may have been written and the output is lost
      rd_out <= {WIDTH{1'bx}};
      if (we_in !== 1'b0) begin
        if (^addr_in === 1'bx) begin
          for (index = 0; index < DEPTH; index = index + 1) begin
            mem[index] <= {WIDTH{1'bx}};
          end
        end else begin
          mem[addr_in] <= {WIDTH{1'bx}};
        end
      end
    end
  end

endmodule
