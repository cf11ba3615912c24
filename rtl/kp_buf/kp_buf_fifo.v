module kp_buf_fifo (
    clk,
    rst_n,
    wr_valid,
    wr_data,
    rd_valid,
    rd_ready,
    rd_data,
    count,
    full,
    empty
);

  parameter WIDTH = 526;

  localparam DEPTH = 16;
  localparam PTR_W = 4;
  localparam COUNT_W = PTR_W + 1;
  localparam [COUNT_W-1:0] COUNT_FULL = DEPTH;

  input wire clk;
  input wire rst_n;
  input wire wr_valid;
  input wire [WIDTH-1:0] wr_data;
  output wire rd_valid;
  input wire rd_ready;
  output wire [WIDTH-1:0] rd_data;
  output wire [COUNT_W-1:0] count;
  output wire full;
  output wire empty;

  // pointers and occupancy
  reg [PTR_W-1:0] wr_ptr_q;
  reg [PTR_W-1:0] rd_ptr_q;
  reg [COUNT_W-1:0] count_q;
  reg full_q;
  reg empty_q;
  reg [COUNT_W-1:0] count_next;
  wire push;
  wire pop;

  assign push = wr_valid && !full_q;
  assign pop  = rd_ready && !empty_q;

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
      wr_ptr_q <= {PTR_W{1'b0}};
      rd_ptr_q <= {PTR_W{1'b0}};
      count_q  <= {COUNT_W{1'b0}};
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
      full_q  <= count_next == COUNT_FULL;
      empty_q <= count_next == {COUNT_W{1'b0}};
    end
  end

  // entries
  // each entry is a plain register behind its own clock gate, so only the
  // entry being written toggles and no memory is inferred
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

  assign rd_data  = entries[rd_ptr_q*WIDTH+:WIDTH];
  assign rd_valid = !empty_q;
  assign count    = count_q;
  assign full     = full_q;
  assign empty    = empty_q;

endmodule
