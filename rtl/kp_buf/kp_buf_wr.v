module kp_buf_wr (
    clk,
    rst_n,
    scan_en,
    ig_cell_valid,
    ig_cell_data,
    ig_cell_port,
    ig_cell_first,
    ig_cell_last,
    ig_cell_bytes,
    ig_cell_err,
    lk_port_rej,
    lk_fl_avail,
    lk_fl_head,
    lk_bank_free_nz,
    bf_wr_awake,
    bf_rq_valid_s0,
    bf_rq_bank_s0,
    bf_rq_waited_s0,
    bf_wr_valid,
    bf_wr_write,
    bf_wr_cell,
    bf_wr_port,
    bf_wr_first,
    bf_wr_last,
    bf_wr_bytes,
    bf_wr_err,
    bf_wr_nofree,
    bf_wr_conflict,
    bf_ac_code,
    bf_fifo_empty,
    bf_ws_valid_s1
);

  parameter NUM_PORTS = 1;

  `include "kp_params.vh"
  `include "kp_cell.vh"

  localparam LANE_W = 64;
  localparam CODE_W = 72;
  localparam FIFO_COUNT_W = 5;
  localparam [FIFO_COUNT_W-1:0] FIFO_PRESSURE = 5'd8;
  localparam FIFO_W = KP_CELL_W + KP_PORT_W + 2 + KP_CELL_BYTES_W + KP_CERR_W;
  localparam SIDE_W = FIFO_W - KP_CELL_W;

  // fifo word fields
  localparam F_PORT_LSB = KP_CELL_W;
  localparam F_FIRST = F_PORT_LSB + KP_PORT_W;
  localparam F_LAST = F_FIRST + 1;
  localparam F_BYTES_LSB = F_LAST + 1;
  localparam F_ERR_LSB = F_BYTES_LSB + KP_CELL_BYTES_W;

  input wire clk;
  input wire rst_n;
  input wire scan_en;

  input wire ig_cell_valid;
  input wire [KP_CELL_W-1:0] ig_cell_data;
  input wire [KP_PORT_W-1:0] ig_cell_port;
  input wire ig_cell_first;
  input wire ig_cell_last;
  input wire [KP_CELL_BYTES_W-1:0] ig_cell_bytes;
  input wire [KP_CERR_W-1:0] ig_cell_err;

  input wire [NUM_PORTS-1:0] lk_port_rej;
  input wire [KP_BANKS-1:0] lk_fl_avail;
  input wire [KP_BANKS*KP_ROW_W-1:0] lk_fl_head;
  input wire [KP_BANKS-1:0] lk_bank_free_nz;
  input wire [KP_BANKS-1:0] bf_wr_awake;

  input wire bf_rq_valid_s0;
  input wire [KP_BANK_W-1:0] bf_rq_bank_s0;
  input wire bf_rq_waited_s0;

  output wire bf_wr_valid;
  output wire bf_wr_write;
  output wire [KP_CELL_IDX_W-1:0] bf_wr_cell;
  output wire [KP_PORT_W-1:0] bf_wr_port;
  output wire bf_wr_first;
  output wire bf_wr_last;
  output wire [KP_CELL_BYTES_W-1:0] bf_wr_bytes;
  output wire [KP_CERR_W-1:0] bf_wr_err;
  output wire bf_wr_nofree;
  output wire bf_wr_conflict;
  output wire [KP_BANK_WORD_W-1:0] bf_ac_code;
  output wire bf_fifo_empty;
  output wire bf_ws_valid_s1;

  // elastic fifo
  wire [FIFO_W-1:0] bf_fifo_in_s0;
  wire [FIFO_W-1:0] bf_fifo_out_s0;
  wire bf_fifo_valid_s0;
  wire bf_fifo_pop_s0;
  wire bf_ws_load;

  wire [FIFO_COUNT_W-1:0] bf_fifo_count;

  // the cell bus has no backpressure, so full is left to the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire bf_fifo_full;
  /* verilator lint_on UNUSEDSIGNAL */

  assign bf_fifo_in_s0 = {
    ig_cell_err, ig_cell_bytes, ig_cell_last, ig_cell_first, ig_cell_port, ig_cell_data
  };

  kp_buf_fifo #(
      .WIDTH(FIFO_W)
  ) u_fifo (
      .clk(clk),
      .scan_en(scan_en),
      .rst_n(rst_n),
      .wr_valid(ig_cell_valid),
      .wr_data(bf_fifo_in_s0),
      .rd_valid(bf_fifo_valid_s0),
      .rd_ready(bf_ws_load),
      .rd_data(bf_fifo_out_s0),
      .count(bf_fifo_count),
      .full(bf_fifo_full),
      .empty(bf_fifo_empty)
  );

  assign bf_fifo_pop_s0 = bf_fifo_valid_s0 && bf_ws_load;

  // lane encode
  wire [KP_BANK_WORD_W-1:0] bf_code_s0;

  genvar lane;
  generate
    for (lane = 0; lane < KP_ECC_LANES; lane = lane + 1) begin : g_enc
      kp_secded_enc u_enc (
          .data_in (bf_fifo_out_s0[lane*LANE_W+:LANE_W]),
          .code_out(bf_code_s0[lane*CODE_W+:CODE_W])
      );
    end
  endgenerate

  // write stage register
  reg bf_ws_valid_q;
  reg [SIDE_W-1:0] bf_ws_side_q;
  reg [KP_BANK_WORD_W-1:0] bf_ws_code_q;
  wire bf_ws_done;
  wire bf_ws_gclk;

  assign bf_ws_load = !bf_ws_valid_q || bf_ws_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_ws_valid_q <= 1'b0;
      bf_ws_side_q  <= {SIDE_W{1'b0}};
    end else begin
      if (bf_ws_load) begin
        bf_ws_valid_q <= bf_fifo_valid_s0;
      end
      if (bf_fifo_pop_s0) begin
        bf_ws_side_q <= bf_fifo_out_s0[FIFO_W-1:KP_CELL_W];
      end
    end
  end

  kp_clock_gate u_ws_gate (
      .clk(clk),
      .gate_en(bf_fifo_pop_s0),
      .test_en(scan_en),
      .gate_clk(bf_ws_gclk)
  );

  always @(posedge bf_ws_gclk) begin
    bf_ws_code_q <= bf_code_s0;
  end

  assign bf_wr_port = bf_ws_side_q[F_PORT_LSB-KP_CELL_W+:KP_PORT_W];
  assign bf_wr_first = bf_ws_side_q[F_FIRST-KP_CELL_W];
  assign bf_wr_last = bf_ws_side_q[F_LAST-KP_CELL_W];
  assign bf_wr_bytes = bf_ws_side_q[F_BYTES_LSB-KP_CELL_W+:KP_CELL_BYTES_W];
  assign bf_wr_err = bf_ws_side_q[F_ERR_LSB-KP_CELL_W+:KP_CERR_W];
  assign bf_ws_valid_s1 = bf_ws_valid_q;

  // port reject
  wire bf_ws_rej_s1;

  generate
    if (NUM_PORTS == 1) begin : g_rej_one
      assign bf_ws_rej_s1 = lk_port_rej[0];
    end else begin : g_rej_many
      assign bf_ws_rej_s1 = lk_port_rej[bf_wr_port];
    end
  endgenerate

  // bank steering
  // a read that has waited once goes first, unless the fifo is half full.
  // Then writes keep the bank and the read waits longer, because only
  // writes can keep the fifo from overflowing when a single bank has free
  // cells.
  wire [KP_BANKS-1:0] bf_read_mask;
  wire [KP_BANKS-1:0] bf_cand;
  wire [KP_BANKS-1:0] bf_other;
  wire bf_take_other;
  wire bf_take_read;
  wire bf_pressure;
  wire bf_any_free;
  reg [KP_BANK_W-1:0] bf_low_bank;
  wire [KP_BANK_W-1:0] bf_wr_bank;
  integer bank;

  assign bf_read_mask = bf_rq_valid_s0 ? ({{(KP_BANKS - 1) {1'b0}}, 1'b1} << bf_rq_bank_s0) :
      {KP_BANKS{1'b0}};
  assign bf_cand = bf_wr_awake & lk_fl_avail;
  assign bf_other = bf_cand & ~bf_read_mask;
  assign bf_take_other = |bf_other;
  assign bf_take_read = !bf_take_other && (|(bf_cand & bf_read_mask)) &&
      (!bf_rq_waited_s0 || bf_pressure);
  assign bf_any_free = |lk_bank_free_nz;
  assign bf_pressure = bf_fifo_count >= FIFO_PRESSURE;

  always @(*) begin
    bf_low_bank = {KP_BANK_W{1'b0}};
    for (bank = KP_BANKS - 1; bank >= 0; bank = bank - 1) begin
      if (bf_other[bank]) begin
        bf_low_bank = bank[KP_BANK_W-1:0];
      end
    end
  end

  assign bf_wr_bank = bf_take_other ? bf_low_bank : bf_rq_bank_s0;

  // outcome
  // a cell that finds free cells only in sleeping or waking banks waits in
  // the stage, and the fifo absorbs the arrivals behind it
  wire bf_ws_write;
  wire bf_ws_nofree;

  assign bf_ws_write = bf_ws_valid_q && !bf_ws_rej_s1 && (bf_take_other || bf_take_read);
  assign bf_ws_nofree = bf_ws_valid_q && !bf_ws_rej_s1 && !bf_take_other && !bf_take_read &&
      !bf_any_free;
  assign bf_ws_done = (bf_ws_valid_q && bf_ws_rej_s1) || bf_ws_write || bf_ws_nofree;

  assign bf_wr_valid = bf_ws_done;
  assign bf_wr_write = bf_ws_write;
  assign bf_wr_nofree = bf_ws_nofree;
  assign bf_wr_cell = {bf_wr_bank, lk_fl_head[bf_wr_bank*KP_ROW_W+:KP_ROW_W]};
  assign bf_wr_conflict = bf_ws_write && bf_take_read;

  // bank access stage
  // the code word of a cell written in this cycle reaches the banks in the
  // next cycle, with the row and enables that kp_buf registers. The stage
  // loads in every cycle with a cell, which writes or waits with its code.
  reg [KP_BANK_WORD_W-1:0] bf_ac_code_q;
  wire bf_ac_gclk;

  kp_clock_gate u_ac_gate (
      .clk(clk),
      .gate_en(bf_ws_valid_q),
      .test_en(scan_en),
      .gate_clk(bf_ac_gclk)
  );

  always @(posedge bf_ac_gclk) begin
    bf_ac_code_q <= bf_ws_code_q;
  end

  assign bf_ac_code = bf_ac_code_q;

endmodule
