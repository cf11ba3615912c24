module kp_link_roll (
    clk,
    rst_n,
    rb_job_valid,
    rb_job_ready,
    rb_job_head,
    rb_job_cells,
    rb_job_held,
    rb_link_en,
    rb_link_row,
    rb_link_grant,
    rb_link_data,
    rb_free_room,
    rb_free_valid,
    rb_free_cell,
    rb_free_held,
    rb_busy
);

  parameter BANKS = 8;
  parameter ROWS = 2048;
  parameter JOB_DEPTH = 8;

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam ROW_W = $clog2(ROWS);
  localparam CELL_W = BANK_W + ROW_W;
  localparam CC_W = KP_PKT_CELLS_W;
  localparam JOB_W = CELL_W + CC_W + 1;
  localparam [CC_W-1:0] ONE_CELL = 1;

  input wire clk;
  input wire rst_n;
  input wire rb_job_valid;
  output wire rb_job_ready;
  input wire [CELL_W-1:0] rb_job_head;
  input wire [CC_W-1:0] rb_job_cells;
  input wire rb_job_held;
  output wire [BANKS-1:0] rb_link_en;
  output wire [ROW_W-1:0] rb_link_row;
  input wire [BANKS-1:0] rb_link_grant;
  input wire [BANKS*CELL_W-1:0] rb_link_data;
  input wire [BANKS-1:0] rb_free_room;
  output wire rb_free_valid;
  output wire [CELL_W-1:0] rb_free_cell;
  output wire rb_free_held;
  output wire rb_busy;

  wire job_valid;
  wire [JOB_W-1:0] job_data;
  wire job_pop;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(JOB_DEPTH):0] jobs_count;
  wire jobs_full;
  wire jobs_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  kp_fifo #(
      .WIDTH(JOB_W),
      .DEPTH(JOB_DEPTH)
  ) u_jobs (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(rb_job_valid),
      .wr_ready(rb_job_ready),
      .wr_data({rb_job_held, rb_job_cells, rb_job_head}),
      .rd_valid(job_valid),
      .rd_ready(job_pop),
      .rd_data(job_data),
      .count(jobs_count),
      .full(jobs_full),
      .empty(jobs_empty)
  );

  reg active_q;
  reg [CELL_W-1:0] cell_q;
  reg follow_q;
  reg [CC_W-1:0] rem_q;
  reg held_q;
  reg [BANKS-1:0] link_sel_q;

  // link result of the bank read in the previous cycle
  reg [CELL_W-1:0] link_out;
  integer i;
  always @(*) begin
    link_out = {CELL_W{1'b0}};
    for (i = 0; i < BANKS; i = i + 1) begin
      if (link_sel_q[i]) begin
        link_out = link_out | rb_link_data[i*CELL_W+:CELL_W];
      end
    end
  end

  // free one cur_cell a cycle, reading its link first unless it is the last
  wire [CELL_W-1:0] cur_cell = follow_q ? link_out : cell_q;
  wire [BANK_W-1:0] bank = cur_cell[CELL_W-1:ROW_W];
  wire need_link = rem_q != ONE_CELL;
  wire room = rb_free_room[bank];
  wire free = active_q && room && (!need_link || rb_link_grant[bank]);
  wire done = free && !need_link;
  assign job_pop = job_valid && (!active_q || done);

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      assign rb_link_en[b] = active_q && room && need_link && (bank == b);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      follow_q <= 1'b0;
      rem_q <= {CC_W{1'b0}};
      held_q <= 1'b0;
      link_sel_q <= {BANKS{1'b0}};
    end else begin
      link_sel_q <= rb_link_en & rb_link_grant;
      if (job_pop) begin
        active_q <= 1'b1;
        follow_q <= 1'b0;
        rem_q <= job_data[CELL_W+:CC_W];
        held_q <= job_data[JOB_W-1];
      end else begin
        if (done) begin
          active_q <= 1'b0;
        end
        follow_q <= free && need_link;
        if (free) begin
          rem_q <= rem_q - 1'b1;
        end
      end
    end
  end

  always @(posedge clk) begin
    cell_q <= job_pop ? job_data[CELL_W-1:0] : cur_cell;
  end

  assign rb_link_row = cur_cell[ROW_W-1:0];
  assign rb_free_valid = free;
  assign rb_free_cell = cur_cell;
  assign rb_free_held = held_q;
  assign rb_busy = active_q || job_valid;

endmodule
