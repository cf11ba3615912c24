module kp_link_dram (
    clk,
    rst_n,
    scan_en,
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

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  `include "kp_records.vh"
  // verilator lint_on UNUSEDPARAM

  parameter ROWS = 2048;
  parameter WORD_W = KP_CELL_IDX_W + KP_PD_W;
  parameter BUF_DEPTH = 4;

  localparam ROW_W = $clog2(ROWS);
  localparam BC_W = $clog2(BUF_DEPTH + 1);
  localparam BI_W = $clog2(BUF_DEPTH);
  localparam RAM_W = WORD_W + 1;
  localparam [31:0] BUF_LIMIT_32 = BUF_DEPTH - 2;
  localparam [BC_W-1:0] BUF_LIMIT = BUF_LIMIT_32[BC_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire scan_en;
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

  // write buffer, a ring; a write always lands in the slot at the write pointer
  reg [ROW_W-1:0] buf_row_q[0:BUF_DEPTH-1];
  reg [WORD_W-1:0] buf_data_q[0:BUF_DEPTH-1];
  reg [BI_W-1:0] wr_ptr_q;
  reg [BI_W-1:0] rd_ptr_q;
  reg [BC_W-1:0] buf_count_q;
  reg near_full_q;
  reg fwd_q;
  reg [BI_W-1:0] fwd_slot_q;
  reg fwd_kept_q;
  reg [WORD_W-1:0] kept_data_q;
  reg check_q;
  reg parity_err_q;

  wire [RAM_W-1:0] ram_rdata;
  wire ram_awake;
  wire access_ok = dr_bank_awake && ram_awake;

  // forwarding, youngest match wins
  reg hit;
  reg [BI_W-1:0] hit_slot;
  reg [BI_W-1:0] age_slot;
  integer i;
  always @(*) begin
    hit = 1'b0;
    hit_slot = rd_ptr_q;
    age_slot = rd_ptr_q;
    for (i = 0; i < BUF_DEPTH; i = i + 1) begin
      if (i < buf_count_q && buf_row_q[age_slot] == dr_rd_row) begin
        hit = 1'b1;
        hit_slot = age_slot;
      end
      age_slot = age_slot + 1'b1;
    end
  end

  // A read takes the ram port even when the buffer holds its row, so that the
  // write side does not wait for the row compare; the buffered word wins.
  wire buf_nonempty = buf_count_q != {BC_W{1'b0}};
  wire write_slot = access_ok && !dr_rd_en;
  wire drain = write_slot && buf_nonempty;
  wire bypass = write_slot && !buf_nonempty && dr_wr_en;
  wire [ROW_W-1:0] write_row = buf_nonempty ? buf_row_q[rd_ptr_q] : dr_wr_row;
  wire [WORD_W-1:0] write_word = buf_nonempty ? buf_data_q[rd_ptr_q] : dr_wr_data;

  kp_ram_sp #(
      .DEPTH(ROWS),
      .WIDTH(RAM_W),
      .WAKE_CYCLES(4)
  ) u_ram (
      .clk(clk),
      .scan_en(scan_en),
      .rst_n(rst_n),
      .ram_en(dr_rd_en || drain || bypass),
      .ram_we(drain || bypass),
      .ram_addr(dr_rd_en ? dr_rd_row : write_row),
      .ram_wdata({^write_word, write_word}),
      .ram_rdata(ram_rdata),
      .ram_sleep(dr_sleep),
      .ram_awake(ram_awake)
  );

  // buffer next state; the slot at the write pointer is free whenever a write comes
  // The count is formed for a cycle with a read and for one without, and the read
  // enable, which comes late from the dequeue pick, only chooses between them.
  wire enqueue = dr_wr_en && !bypass;
  wire idle_drain = access_ok && buf_nonempty;
  wire idle_bypass = access_ok && !buf_nonempty && dr_wr_en;
  wire [BC_W-1:0] read_next_count = buf_count_q + {{(BC_W - 1) {1'b0}}, dr_wr_en};
  wire [BC_W-1:0] idle_next_count = buf_count_q - {{(BC_W - 1) {1'b0}}, idle_drain}
                                  + {{(BC_W - 1) {1'b0}}, dr_wr_en && !idle_bypass};
  wire read_near_full = read_next_count > BUF_LIMIT;
  wire idle_near_full = idle_next_count > BUF_LIMIT;
  wire [BC_W-1:0] buf_next_count = dr_rd_en ? read_next_count : idle_next_count;
  wire buf_next_near_full = dr_rd_en ? read_near_full : idle_near_full;

  wire buf_clk;
  kp_clock_gate u_buf_gate (
      .clk(clk),
      .gate_en(dr_wr_en),
      .test_en(scan_en),
      .gate_clk(buf_clk)
  );

  always @(posedge buf_clk) begin
    buf_row_q[wr_ptr_q]  <= dr_wr_row;
    buf_data_q[wr_ptr_q] <= dr_wr_data;
  end

  // The forwarded word is taken from its slot a cycle after the read. Only the
  // slot at the write pointer can change in between, so its word is kept aside.
  wire kept_clk;
  kp_clock_gate u_kept_gate (
      .clk(clk),
      .gate_en(dr_rd_en && dr_wr_en),
      .test_en(scan_en),
      .gate_clk(kept_clk)
  );

  always @(posedge kept_clk) begin
    kept_data_q <= buf_data_q[wr_ptr_q];
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= {BI_W{1'b0}};
      rd_ptr_q <= {BI_W{1'b0}};
      buf_count_q <= {BC_W{1'b0}};
      near_full_q <= 1'b0;
      fwd_q <= 1'b0;
      fwd_slot_q <= {BI_W{1'b0}};
      fwd_kept_q <= 1'b0;
      check_q <= 1'b0;
      parity_err_q <= 1'b0;
    end else begin
      if (dr_sleep) begin
        wr_ptr_q <= {BI_W{1'b0}};
        rd_ptr_q <= {BI_W{1'b0}};
      end else begin
        wr_ptr_q <= wr_ptr_q + {{(BI_W - 1) {1'b0}}, enqueue};
        rd_ptr_q <= rd_ptr_q + {{(BI_W - 1) {1'b0}}, drain};
      end
      buf_count_q <= dr_sleep ? {BC_W{1'b0}} : buf_next_count;
      near_full_q <= !dr_sleep && buf_next_near_full;
      if (dr_rd_en) begin
        fwd_q <= hit;
        fwd_slot_q <= hit_slot;
        fwd_kept_q <= dr_wr_en && (hit_slot == wr_ptr_q);
      end
      check_q <= dr_rd_en && !hit;
      parity_err_q <= check_q && ^ram_rdata;
    end
  end

  wire [WORD_W-1:0] fwd_data = fwd_kept_q ? kept_data_q : buf_data_q[fwd_slot_q];
  assign dr_rd_data = fwd_q ? fwd_data : ram_rdata[WORD_W-1:0];
  assign dr_near_full = near_full_q;
  assign dr_parity_err = parity_err_q;
  assign dr_busy = buf_nonempty;

endmodule
