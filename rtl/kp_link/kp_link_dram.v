module kp_link_dram (
    clk,
    rst_n,
    dr_sleep,
    dr_bank_awake,
    dr_rd_en,
    dr_rd_row,
    dr_rd_data,
    dr_wr_en,
    dr_wr_row,
    dr_wr_data,
    dr_near_full,
    dr_parity_err,
    dr_busy
);

  parameter ROWS = 2048;
  parameter WORD_W = 109;
  parameter BUF_DEPTH = 4;

  localparam ROW_W = $clog2(ROWS);
  localparam BC_W = $clog2(BUF_DEPTH + 1);
  localparam BI_W = $clog2(BUF_DEPTH);
  localparam RAM_W = WORD_W + 1;
  localparam [31:0] BUF_LIMIT_32 = BUF_DEPTH - 2;
  localparam [BC_W-1:0] BUF_LIMIT = BUF_LIMIT_32[BC_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire dr_sleep;
  input wire dr_bank_awake;
  input wire dr_rd_en;
  input wire [ROW_W-1:0] dr_rd_row;
  output wire [WORD_W-1:0] dr_rd_data;
  input wire dr_wr_en;
  input wire [ROW_W-1:0] dr_wr_row;
  input wire [WORD_W-1:0] dr_wr_data;
  output wire dr_near_full;
  output wire dr_parity_err;
  output wire dr_busy;

  // write buffer, oldest entry first
  reg [ROW_W-1:0] buf_row_q[0:BUF_DEPTH-1];
  reg [WORD_W-1:0] buf_data_q[0:BUF_DEPTH-1];
  reg [BC_W-1:0] buf_count_q;
  reg near_full_q;
  reg fwd_q;
  reg [WORD_W-1:0] fwd_data_q;
  reg check_q;
  reg parity_err_q;

  wire [RAM_W-1:0] ram_rdata;
  wire ram_awake;
  wire access_ok = dr_bank_awake && ram_awake;

  // forwarding, youngest match wins
  reg hit;
  reg [WORD_W-1:0] hit_data;
  integer i;
  always @(*) begin
    hit = 1'b0;
    hit_data = buf_data_q[0];
    for (i = 0; i < BUF_DEPTH; i = i + 1) begin
      if (i < buf_count_q && buf_row_q[i] == dr_rd_row) begin
        hit = 1'b1;
        hit_data = buf_data_q[i];
      end
    end
  end

  // the oldest buffered write goes first, else the new one bypasses the buffer
  wire buf_nonempty = buf_count_q != {BC_W{1'b0}};
  wire ram_read = dr_rd_en && !hit;
  wire write_slot = access_ok && !ram_read;
  wire drain = write_slot && buf_nonempty;
  wire bypass = write_slot && !buf_nonempty && dr_wr_en;
  wire [ROW_W-1:0] write_row = buf_nonempty ? buf_row_q[0] : dr_wr_row;
  wire [WORD_W-1:0] write_word = buf_nonempty ? buf_data_q[0] : dr_wr_data;

  kp_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(RAM_W),
      .WAKE_CYCLES(4)
  ) u_ram (
      .clk(clk),
      .rst_n(rst_n),
      .ram_en(ram_read || drain || bypass),
      .ram_we(drain || bypass),
      .ram_addr(ram_read ? dr_rd_row : write_row),
      .ram_wdata({^write_word, write_word}),
      .ram_rdata(ram_rdata),
      .ram_sleep(dr_sleep),
      .ram_awake(ram_awake)
  );

  // buffer next state
  wire enqueue = dr_wr_en && !bypass;
  wire [BC_W-1:0] buf_kept = buf_count_q - {{(BC_W - 1) {1'b0}}, drain};
  wire [BI_W-1:0] buf_slot = buf_kept[BI_W-1:0];
  wire [BC_W-1:0] buf_next_count = buf_kept + {{(BC_W - 1) {1'b0}}, enqueue};

  wire buf_clk;
  kp_clock_gate u_buf_gate (
      .clk(clk),
      .gate_en(drain || enqueue),
      .test_en(1'b0),
      .gate_clk(buf_clk)
  );

  always @(posedge buf_clk) begin
    if (drain) begin
      for (i = 0; i < BUF_DEPTH - 1; i = i + 1) begin
        buf_row_q[i]  <= buf_row_q[i+1];
        buf_data_q[i] <= buf_data_q[i+1];
      end
    end
    if (enqueue) begin
      buf_row_q[buf_slot]  <= dr_wr_row;
      buf_data_q[buf_slot] <= dr_wr_data;
    end
  end

  wire fwd_clk;
  kp_clock_gate u_fwd_gate (
      .clk(clk),
      .gate_en(dr_rd_en),
      .test_en(1'b0),
      .gate_clk(fwd_clk)
  );

  always @(posedge fwd_clk) begin
    fwd_data_q <= hit_data;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_count_q <= {BC_W{1'b0}};
      near_full_q <= 1'b0;
      fwd_q <= 1'b0;
      check_q <= 1'b0;
      parity_err_q <= 1'b0;
    end else begin
      buf_count_q <= dr_sleep ? {BC_W{1'b0}} : buf_next_count;
      near_full_q <= !dr_sleep && (buf_next_count > BUF_LIMIT);
      if (dr_rd_en) begin
        fwd_q <= hit;
      end
      check_q <= ram_read;
      parity_err_q <= check_q && ^ram_rdata;
    end
  end

  assign dr_rd_data = fwd_q ? fwd_data_q : ram_rdata[WORD_W-1:0];
  assign dr_near_full = near_full_q;
  assign dr_parity_err = parity_err_q;
  assign dr_busy = buf_nonempty;

endmodule
