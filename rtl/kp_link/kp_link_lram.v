module kp_link_lram (
    clk,
    rst_n,
    scan_en,
    lr_sleep,
    lr_bank_awake,
    lr_walk_en,
    lr_walk_row,
    lr_walk_data,
    lr_wr_en,
    lr_wr_row,
    lr_wr_data,
    lr_full,
    lr_parity_err,
    lr_busy
);

  parameter ROWS = 2048;
  parameter CELL_W = 14;
  parameter BUF_DEPTH = 4;

  localparam ROW_W = $clog2(ROWS);
  localparam BC_W = $clog2(BUF_DEPTH + 1);
  localparam BI_W = $clog2(BUF_DEPTH);
  localparam RAM_W = CELL_W + 1;
  localparam [31:0] BUF_FULL_32 = BUF_DEPTH;
  localparam [BC_W-1:0] BUF_FULL = BUF_FULL_32[BC_W-1:0] - 1'b1;

  input wire clk;
  input wire rst_n;
  input wire scan_en;
  input wire lr_sleep;
  input wire lr_bank_awake;
  input wire lr_walk_en;
  input wire [ROW_W-1:0] lr_walk_row;
  output wire [CELL_W-1:0] lr_walk_data;
  input wire lr_wr_en;
  input wire [ROW_W-1:0] lr_wr_row;
  input wire [CELL_W-1:0] lr_wr_data;
  output wire lr_full;
  output wire lr_parity_err;
  output wire lr_busy;

  // write buffer, a ring; full keeps a spare slot for the write of the cycle
  reg [ROW_W-1:0] buf_row_q[0:BUF_DEPTH-1];
  reg [CELL_W-1:0] buf_data_q[0:BUF_DEPTH-1];
  reg [BI_W-1:0] wr_ptr_q;
  reg [BI_W-1:0] rd_ptr_q;
  reg [BC_W-1:0] buf_count_q;
  reg full_q;

  reg walk_fwd_q;
  reg [CELL_W-1:0] walk_fwd_data_q;
  reg check_q;
  reg parity_err_q;

  wire [RAM_W-1:0] ram_rdata;
  wire ram_awake;
  wire access_ok = lr_bank_awake && ram_awake;

  // forwarding, youngest match wins
  reg walk_hit;
  reg [CELL_W-1:0] walk_hit_data;
  reg [BI_W-1:0] age_slot;
  integer i;
  always @(*) begin
    walk_hit = 1'b0;
    walk_hit_data = buf_data_q[rd_ptr_q];
    age_slot = rd_ptr_q;
    for (i = 0; i < BUF_DEPTH; i = i + 1) begin
      if (i < buf_count_q && buf_row_q[age_slot] == lr_walk_row) begin
        walk_hit = 1'b1;
        walk_hit_data = buf_data_q[age_slot];
      end
      age_slot = age_slot + 1'b1;
    end
  end

  // port order: walker, then a buffered write
  wire buf_nonempty = buf_count_q != {BC_W{1'b0}};
  wire walk_ram = lr_walk_en && !walk_hit;
  wire drain = access_ok && buf_nonempty && !walk_ram;
  wire ram_read = walk_ram;
  wire [ROW_W-1:0] read_row = lr_walk_row;

  kp_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(RAM_W),
      .WAKE_CYCLES(4)
  ) u_ram (
      .clk(clk),
      .scan_en(scan_en),
      .rst_n(rst_n),
      .ram_en(ram_read || drain),
      .ram_we(drain),
      .ram_addr(drain ? buf_row_q[rd_ptr_q] : read_row),
      .ram_wdata({^buf_data_q[rd_ptr_q], buf_data_q[rd_ptr_q]}),
      .ram_rdata(ram_rdata),
      .ram_sleep(lr_sleep),
      .ram_awake(ram_awake)
  );

  // buffer next state; the write slot comes from the write pointer alone, off the walker loop
  wire [BI_W-1:0] wr_ptr_next = wr_ptr_q + {{(BI_W - 1) {1'b0}}, lr_wr_en};
  wire [BC_W-1:0] buf_next_count = buf_count_q - {{(BC_W - 1) {1'b0}}, drain}
                                 + {{(BC_W - 1) {1'b0}}, lr_wr_en};

  wire buf_clk;
  kp_clock_gate u_buf_gate (
      .clk(clk),
      .gate_en(lr_wr_en),
      .test_en(scan_en),
      .gate_clk(buf_clk)
  );

  // The link write settles late, so each entry compares the write pointer
  // with its own index ahead of time, and the write only picks the comparison.
  reg [BUF_DEPTH-1:0] slot_hit;
  integer w;

  always @(*) begin
    for (w = 0; w < BUF_DEPTH; w = w + 1) begin
      slot_hit[w] = lr_wr_en && (wr_ptr_q == w[BI_W-1:0]);
    end
  end

  always @(posedge buf_clk) begin
    for (w = 0; w < BUF_DEPTH; w = w + 1) begin
      if (slot_hit[w]) begin
        buf_row_q[w]  <= lr_wr_row;
        buf_data_q[w] <= lr_wr_data;
      end
    end
  end

  always @(posedge clk) begin
    if (lr_walk_en) begin
      walk_fwd_data_q <= walk_hit_data;
    end
  end

  // a sleeping bank has no live cell, so its pending links are void
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {BI_W{1'b0}};
      rd_ptr_q <= {BI_W{1'b0}};
      buf_count_q <= {BC_W{1'b0}};
      full_q <= 1'b0;
      walk_fwd_q <= 1'b0;
      check_q <= 1'b0;
      parity_err_q <= 1'b0;
    end else begin
      if (lr_sleep) begin
        wr_ptr_q <= {BI_W{1'b0}};
        rd_ptr_q <= {BI_W{1'b0}};
      end else begin
        wr_ptr_q <= wr_ptr_next;
        rd_ptr_q <= rd_ptr_q + {{(BI_W - 1) {1'b0}}, drain};
      end
      buf_count_q <= lr_sleep ? {BC_W{1'b0}} : buf_next_count;
      full_q <= !lr_sleep && (buf_next_count >= BUF_FULL);
      if (lr_walk_en) begin
        walk_fwd_q <= walk_hit;
      end
      check_q <= ram_read;
      parity_err_q <= check_q && ^ram_rdata;
    end
  end

  assign lr_walk_data = walk_fwd_q ? walk_fwd_data_q : ram_rdata[CELL_W-1:0];
  assign lr_full = full_q;
  assign lr_parity_err = parity_err_q;
  assign lr_busy = buf_nonempty;

endmodule
