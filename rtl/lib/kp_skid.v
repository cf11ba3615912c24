module kp_skid #(
    parameter WIDTH = 8
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output wire             out_valid,
    input  wire             out_ready,
    output wire [WIDTH-1:0] out_data
);

  reg              out_valid_q;
  reg  [WIDTH-1:0] out_data_q;
  reg              skid_valid_q;
  reg  [WIDTH-1:0] skid_data_q;
  reg              in_ready_q;

  wire             accept = in_valid && in_ready_q;
  wire             out_free = out_ready || !out_valid_q;
  reg              out_valid_next;
  reg              skid_valid_next;

  // next occupancy
  always @(*) begin
    out_valid_next  = out_valid_q;
    skid_valid_next = skid_valid_q;
    if (out_free) begin
      out_valid_next  = skid_valid_q || accept;
      skid_valid_next = 1'b0;
    end else if (accept) begin
      skid_valid_next = 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      skid_valid_q <= 1'b0;
      in_ready_q   <= 1'b1;
    end else begin
      out_valid_q  <= out_valid_next;
      skid_valid_q <= skid_valid_next;
      in_ready_q   <= !skid_valid_next;
    end
  end

  // data
  always @(posedge clk) begin
    if (out_free) begin
      if (skid_valid_q) begin
        out_data_q <= skid_data_q;
      end else if (accept) begin
        out_data_q <= in_data;
      end
    end else if (accept) begin
      skid_data_q <= in_data;
    end
  end

  assign in_ready  = in_ready_q;
  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;

endmodule
