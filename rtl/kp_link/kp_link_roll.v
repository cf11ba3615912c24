module kp_link_roll (
    clk,
    rst_n,
    rb_add_valid,
    rb_add_head,
    rb_add_tail,
    rb_add_cells,
    rb_tail_bank,
    rb_splice_en,
    rb_splice_row,
    rb_splice_data,
    rb_link_en,
    rb_link_row,
    rb_link_grant,
    rb_link_data,
    rb_free_room,
    rb_free_valid,
    rb_free_cell,
    rb_walk_block,
    rb_busy
);

  parameter BANKS = 8;
  parameter ROWS = 2048;
  parameter BACKLOG = 32;

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam ROW_W = $clog2(ROWS);
  localparam CELL_W = BANK_W + ROW_W;
  localparam CC_W = KP_PKT_CELLS_W;
  localparam [KP_CNT_W-1:0] ONE_CELL = 1;
  localparam [31:0] BACKLOG_32 = BACKLOG;
  localparam [KP_CNT_W-1:0] BACKLOG_CELLS = BACKLOG_32[KP_CNT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire rb_add_valid;
  input wire [CELL_W-1:0] rb_add_head;
  input wire [CELL_W-1:0] rb_add_tail;
  input wire [CC_W-1:0] rb_add_cells;
  output wire [BANK_W-1:0] rb_tail_bank;
  output wire [BANKS-1:0] rb_splice_en;
  output wire [ROW_W-1:0] rb_splice_row;
  output wire [CELL_W-1:0] rb_splice_data;
  output wire [BANKS-1:0] rb_link_en;
  output wire [ROW_W-1:0] rb_link_row;
  input wire [BANKS-1:0] rb_link_grant;
  input wire [BANKS*CELL_W-1:0] rb_link_data;
  input wire [BANKS-1:0] rb_free_room;
  output wire rb_free_valid;
  output wire [CELL_W-1:0] rb_free_cell;
  output wire [BANKS-1:0] rb_walk_block;
  output wire rb_busy;

  // rolled-back chains are joined into one list, freed from its head
  reg [KP_CNT_W-1:0] count_q;
  reg [CELL_W-1:0] cell_q;
  reg [CELL_W-1:0] tail_q;
  reg follow_q;
  reg [BANKS-1:0] link_sel_q;
  reg [BANKS-1:0] walk_block_q;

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

  // free one cell a cycle, reading its link first unless it is the last
  wire active = count_q != {KP_CNT_W{1'b0}};
  wire [CELL_W-1:0] cur_cell = follow_q ? link_out : cell_q;
  wire [BANK_W-1:0] bank = cur_cell[CELL_W-1:ROW_W];
  wire need_link = count_q != ONE_CELL;
  wire room = rb_free_room[bank];
  wire free = active && room && (!need_link || rb_link_grant[bank]);
  wire empties = !active || (free && !need_link);
  wire splice = rb_add_valid && !empties;
  wire backlog = count_q >= BACKLOG_CELLS;
  wire [BANK_W-1:0] tail_bank = tail_q[CELL_W-1:ROW_W];

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      assign rb_link_en[b]   = active && room && need_link && (bank == b);
      assign rb_splice_en[b] = splice && (tail_bank == b);
    end
  endgenerate

  // the free is late, so both counts are formed and it only picks one
  wire [KP_CNT_W-1:0] count_add = rb_add_valid ? {{(KP_CNT_W - CC_W) {1'b0}}, rb_add_cells} : {KP_CNT_W{1'b0}};
  wire [KP_CNT_W-1:0] count_next = ({KP_CNT_W{free}} & (count_q + count_add - 1'b1))
                                 | ({KP_CNT_W{!free}} & (count_q + count_add));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= {KP_CNT_W{1'b0}};
      follow_q <= 1'b0;
      link_sel_q <= {BANKS{1'b0}};
      walk_block_q <= {BANKS{1'b0}};
    end else begin
      count_q <= count_next;
      follow_q <= free && need_link;
      link_sel_q <= rb_link_en & rb_link_grant;
      // with a backlog, a link read that lost to the walker wins the next cycle
      walk_block_q <= backlog ? rb_link_en & ~rb_link_grant : {BANKS{1'b0}};
    end
  end

  always @(posedge clk) begin
    cell_q <= (rb_add_valid && empties) ? rb_add_head : cur_cell;
    if (rb_add_valid) begin
      tail_q <= rb_add_tail;
    end
  end

  assign rb_tail_bank = tail_bank;
  assign rb_splice_row = tail_q[ROW_W-1:0];
  assign rb_splice_data = rb_add_head;
  assign rb_link_row = cur_cell[ROW_W-1:0];
  assign rb_free_valid = free;
  assign rb_free_cell = cur_cell;
  assign rb_walk_block = walk_block_q;
  assign rb_busy = active;

endmodule
