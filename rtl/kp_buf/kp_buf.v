module kp_buf (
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
    ig_busy,
    lk_port_rej,
    lk_fl_avail,
    lk_fl_head,
    lk_bank_free_nz,
    lk_bank_live,
    bf_wr_valid,
    bf_wr_write,
    bf_wr_cell,
    bf_wr_port,
    bf_wr_first,
    bf_wr_last,
    bf_wr_bytes,
    bf_wr_err,
    bf_wr_nofree,
    lk_rd_valid,
    lk_rd_cell,
    lk_rd_side,
    lk_rd_rl,
    bf_rd_ready,
    bf_rd_fire,
    bf_rd_cell,
    bf_rd_rl,
    bf_out_valid,
    bf_out_data,
    bf_out_side,
    bf_out_ecc_err,
    cs_sleep_en,
    cs_sleep_idle,
    cs_tick,
    bf_bank_sleep,
    bf_bank_awake,
    bf_ev_ecc_corr,
    bf_ev_ecc_uncorr,
    bf_busy
);

  parameter NUM_PORTS = 1;

  `include "kp_params.vh"
  `include "kp_cell.vh"
  `include "kp_records.vh"

  localparam WAKE_CYCLES = 4;

  input wire clk;
  input wire rst_n;
  input wire scan_en;

  // cell bus
  input wire ig_cell_valid;
  input wire [KP_CELL_W-1:0] ig_cell_data;
  input wire [KP_PORT_W-1:0] ig_cell_port;
  input wire ig_cell_first;
  input wire ig_cell_last;
  input wire [KP_CELL_BYTES_W-1:0] ig_cell_bytes;
  input wire [KP_CERR_W-1:0] ig_cell_err;
  input wire [NUM_PORTS-1:0] ig_busy;

  // free lists
  input wire [NUM_PORTS-1:0] lk_port_rej;
  input wire [KP_BANKS-1:0] lk_fl_avail;
  input wire [KP_BANKS*KP_ROW_W-1:0] lk_fl_head;
  input wire [KP_BANKS-1:0] lk_bank_free_nz;
  input wire [KP_BANKS-1:0] lk_bank_live;

  // write result
  output wire bf_wr_valid;
  output wire bf_wr_write;
  output wire [KP_CELL_IDX_W-1:0] bf_wr_cell;
  output wire [KP_PORT_W-1:0] bf_wr_port;
  output wire bf_wr_first;
  output wire bf_wr_last;
  output wire [KP_CELL_BYTES_W-1:0] bf_wr_bytes;
  output wire [KP_CERR_W-1:0] bf_wr_err;
  output wire bf_wr_nofree;

  // read request and data
  input wire lk_rd_valid;
  input wire [KP_CELL_IDX_W-1:0] lk_rd_cell;
  input wire [KP_RS_W-1:0] lk_rd_side;
  input wire [KP_RL_W-1:0] lk_rd_rl;
  output wire bf_rd_ready;
  output wire bf_rd_fire;
  output wire [KP_CELL_IDX_W-1:0] bf_rd_cell;
  output wire [KP_RL_W-1:0] bf_rd_rl;
  output wire bf_out_valid;
  output wire [KP_CELL_W-1:0] bf_out_data;
  output wire [KP_RS_W-1:0] bf_out_side;
  output wire bf_out_ecc_err;

  // power
  input wire cs_sleep_en;
  input wire [KP_TIME_W-1:0] cs_sleep_idle;
  input wire cs_tick;
  output wire [KP_BANKS-1:0] bf_bank_sleep;
  output wire [KP_BANKS-1:0] bf_bank_awake;

  // events
  output wire bf_ev_ecc_corr;
  output wire bf_ev_ecc_uncorr;
  output wire bf_busy;

  // stage links
  wire bf_rq_valid_s0;
  wire [KP_BANK_W-1:0] bf_rq_bank_s0;
  wire bf_rq_waited_s0;
  wire bf_wr_conflict;
  wire [KP_BANK_WORD_W-1:0] bf_ac_code;
  wire bf_fifo_empty;
  wire bf_ws_valid_s1;
  wire [KP_RS_W-1:0] bf_rd_side;
  wire [KP_BANKS*KP_BANK_WORD_W-1:0] bf_bank_rdata;
  wire bf_out_busy;
  wire [KP_BANKS-1:0] bf_wr_awake;

  // write stage
  kp_buf_wr #(
      .NUM_PORTS(NUM_PORTS)
  ) u_wr (
      .clk(clk),
      .scan_en(scan_en),
      .rst_n(rst_n),
      .ig_cell_valid(ig_cell_valid),
      .ig_cell_data(ig_cell_data),
      .ig_cell_port(ig_cell_port),
      .ig_cell_first(ig_cell_first),
      .ig_cell_last(ig_cell_last),
      .ig_cell_bytes(ig_cell_bytes),
      .ig_cell_err(ig_cell_err),
      .lk_port_rej(lk_port_rej),
      .lk_fl_avail(lk_fl_avail),
      .lk_fl_head(lk_fl_head),
      .lk_bank_free_nz(lk_bank_free_nz),
      .bf_wr_awake(bf_wr_awake),
      .bf_rq_valid_s0(bf_rq_valid_s0),
      .bf_rq_bank_s0(bf_rq_bank_s0),
      .bf_rq_waited_s0(bf_rq_waited_s0),
      .bf_wr_valid(bf_wr_valid),
      .bf_wr_write(bf_wr_write),
      .bf_wr_cell(bf_wr_cell),
      .bf_wr_port(bf_wr_port),
      .bf_wr_first(bf_wr_first),
      .bf_wr_last(bf_wr_last),
      .bf_wr_bytes(bf_wr_bytes),
      .bf_wr_err(bf_wr_err),
      .bf_wr_nofree(bf_wr_nofree),
      .bf_wr_conflict(bf_wr_conflict),
      .bf_ac_code(bf_ac_code),
      .bf_fifo_empty(bf_fifo_empty),
      .bf_ws_valid_s1(bf_ws_valid_s1)
  );

  // read request stage
  kp_buf_rd u_rd (
      .clk(clk),
      .scan_en(scan_en),
      .rst_n(rst_n),
      .lk_rd_valid(lk_rd_valid),
      .lk_rd_cell(lk_rd_cell),
      .lk_rd_side(lk_rd_side),
      .lk_rd_rl(lk_rd_rl),
      .bf_wr_conflict(bf_wr_conflict),
      .bf_rd_ready(bf_rd_ready),
      .bf_rd_fire(bf_rd_fire),
      .bf_rd_cell(bf_rd_cell),
      .bf_rd_rl(bf_rd_rl),
      .bf_rd_side(bf_rd_side),
      .bf_rq_valid_s0(bf_rq_valid_s0),
      .bf_rq_bank_s0(bf_rq_bank_s0),
      .bf_rq_waited_s0(bf_rq_waited_s0)
  );

  // data banks
  // The bank choice of a cycle is registered in the bank access stage and
  // reaches the macros in the next cycle, so their address, enable and write
  // pins are driven from registers and the write bank choice ends at these
  // registers and the free lists. Reads and writes move together, so the
  // banks see them in the order of the choice: a write never meets a read of
  // its bank, and a freed cell is written again only after its old contents
  // were read. A bank chosen in a cycle is used in that cycle, so it is not
  // asleep in its access cycle.
  wire [KP_BANK_W-1:0] bf_wr_bank;
  wire [KP_BANK_W-1:0] bf_rd_bank;
  wire [ KP_BANKS-1:0] bf_bank_write;
  wire [ KP_BANKS-1:0] bf_bank_read;
  wire [ KP_BANKS-1:0] bf_ac_write;
  wire [ KP_BANKS-1:0] bf_ac_read;

  assign bf_wr_bank = bf_wr_cell[KP_CIDX_BANK_LSB+:KP_BANK_W];
  assign bf_rd_bank = bf_rd_cell[KP_CIDX_BANK_LSB+:KP_BANK_W];

  genvar bank;
  generate
    for (bank = 0; bank < KP_BANKS; bank = bank + 1) begin : g_bank
      assign bf_bank_write[bank] = bf_wr_write && (bf_wr_bank == bank);
      assign bf_bank_read[bank]  = bf_rd_fire && (bf_rd_bank == bank);

      // bank access stage
      reg bf_ac_write_q;
      reg bf_ac_read_q;
      reg [KP_ROW_W-1:0] bf_ac_row_q;
      wire bf_ac_gclk;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bf_ac_write_q <= 1'b0;
          bf_ac_read_q  <= 1'b0;
        end else begin
          bf_ac_write_q <= bf_bank_write[bank];
          bf_ac_read_q  <= bf_bank_read[bank];
        end
      end

      kp_clock_gate u_ac_gate (
          .clk(clk),
          .gate_en(bf_bank_write[bank] || bf_bank_read[bank]),
          .test_en(scan_en),
          .gate_clk(bf_ac_gclk)
      );

      always @(posedge bf_ac_gclk) begin
        bf_ac_row_q <= bf_bank_write[bank] ? bf_wr_cell[KP_CIDX_ROW_LSB+:KP_ROW_W] :
            bf_rd_cell[KP_CIDX_ROW_LSB+:KP_ROW_W];
      end

      assign bf_ac_write[bank] = bf_ac_write_q;
      assign bf_ac_read[bank]  = bf_ac_read_q;

      kp_ram_sp #(
          .DEPTH(KP_ROWS),
          .WIDTH(KP_BANK_WORD_W),
          .WAKE_CYCLES(WAKE_CYCLES)
      ) u_ram (
          .clk(clk),
          .scan_en(scan_en),
          .rst_n(rst_n),
          .ram_en(bf_ac_write_q || bf_ac_read_q),
          .ram_we(bf_ac_write_q),
          .ram_addr(bf_ac_row_q),
          .ram_wdata(bf_ac_code),
          .ram_rdata(bf_bank_rdata[bank*KP_BANK_WORD_W+:KP_BANK_WORD_W]),
          .ram_sleep(bf_bank_sleep[bank]),
          .ram_awake(bf_bank_awake[bank])
      );
    end
  endgenerate

  // read data
  kp_buf_out u_out (
      .clk(clk),
      .scan_en(scan_en),
      .rst_n(rst_n),
      .bf_rd_fire(bf_rd_fire),
      .bf_rd_bank(bf_rd_bank),
      .bf_rd_side(bf_rd_side),
      .bf_bank_rdata(bf_bank_rdata),
      .bf_out_valid(bf_out_valid),
      .bf_out_data(bf_out_data),
      .bf_out_side(bf_out_side),
      .bf_out_ecc_err(bf_out_ecc_err),
      .bf_ev_ecc_corr(bf_ev_ecc_corr),
      .bf_ev_ecc_uncorr(bf_ev_ecc_uncorr),
      .bf_out_busy(bf_out_busy)
  );

  // bank sleep
  wire bf_traffic;

  assign bf_traffic = (|ig_busy) || ig_cell_valid || !bf_fifo_empty || bf_ws_valid_s1;

  kp_buf_sleep #(
      .WAKE_CYCLES(WAKE_CYCLES)
  ) u_sleep (
      .clk(clk),
      .rst_n(rst_n),
      .cs_sleep_en(cs_sleep_en),
      .cs_sleep_idle(cs_sleep_idle),
      .cs_tick(cs_tick),
      .lk_bank_live(lk_bank_live),
      .lk_bank_free_nz(lk_bank_free_nz),
      .bf_traffic(bf_traffic),
      .bf_bank_use(bf_bank_write | bf_bank_read | bf_ac_write | bf_ac_read),
      .bf_bank_sleep(bf_bank_sleep),
      .bf_wr_awake(bf_wr_awake)
  );

  assign bf_busy = !bf_fifo_empty || bf_ws_valid_s1 || (|bf_ac_write) || bf_rq_valid_s0 || bf_out_busy;

endmodule
