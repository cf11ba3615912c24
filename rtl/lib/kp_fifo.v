module kp_fifo #(
    parameter WIDTH = 8,
    parameter DEPTH = 4
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   wr_valid,
    output wire                   wr_ready,
    input  wire [      WIDTH-1:0] wr_data,
    output wire                   rd_valid,
    input  wire                   rd_ready,
    output wire [      WIDTH-1:0] rd_data,
    output wire [$clog2(DEPTH):0] count,
    output wire                   full,
    output wire                   empty
);

  localparam ADDR_WIDTH = $clog2(DEPTH);
  localparam [ADDR_WIDTH:0] COUNT_FULL = DEPTH;

  reg  [ADDR_WIDTH-1:0] wr_ptr_q;
  reg  [ADDR_WIDTH-1:0] rd_ptr_q;
  reg  [  ADDR_WIDTH:0] count_q;
  reg                   full_q;
  reg                   empty_q;

  wire                  push = wr_valid && !full_q;
  wire                  pop = rd_ready && !empty_q;
  reg  [  ADDR_WIDTH:0] count_next;

  // occupancy
  always @(*) begin
    count_next = count_q;
    if (push && !pop) begin
      count_next = count_q + 1'b1;
    end else if (pop && !push) begin
      count_next = count_q - 1'b1;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {ADDR_WIDTH{1'b0}};
      rd_ptr_q <= {ADDR_WIDTH{1'b0}};
      count_q  <= {(ADDR_WIDTH + 1) {1'b0}};
      full_q   <= 1'b0;
      empty_q  <= 1'b1;
    end else begin
      if (push) begin
        wr_ptr_q <= wr_ptr_q + 1'b1;
      end
      if (pop) begin
        rd_ptr_q <= rd_ptr_q + 1'b1;
      end
      count_q <= count_next;
      full_q  <= (count_next == COUNT_FULL);
      empty_q <= (count_next == {(ADDR_WIDTH + 1) {1'b0}});
    end
  end

  // storage, each entry clocked only in the cycle it is written
  wire [DEPTH*WIDTH-1:0] entries;

  genvar entry;
  generate
    for (entry = 0; entry < DEPTH; entry = entry + 1) begin : g_entry
      reg  [WIDTH-1:0] data_q;
      wire             entry_clk;

      kp_clock_gate u_gate (
          .clk(clk),
          .gate_en(push && (wr_ptr_q == entry)),
          .test_en(1'b0),
          .gate_clk(entry_clk)
      );

      always @(posedge entry_clk) begin
        data_q <= wr_data;
      end

      assign entries[entry*WIDTH+:WIDTH] = data_q;
    end
  endgenerate

  assign wr_ready = !full_q;
  assign rd_valid = !empty_q;
  assign rd_data  = entries[rd_ptr_q*WIDTH+:WIDTH];
  assign count    = count_q;
  assign full     = full_q;
  assign empty    = empty_q;

endmodule
