module kp_link_walk (
    clk,
    rst_n,
    scan_en,
    wk_pkt_valid,
    wk_pkt_qid,
    wk_pkt_head,
    wk_pkt_desc,
    wk_pkt_pop,
    wk_link_data,
    wk_link_full,
    wk_link_en,
    wk_link_row,
    sc_rd_room,
    bf_rd_ready,
    lk_rd_valid,
    lk_rd_cell,
    lk_rd_side,
    lk_rd_rl,
    wk_busy
);

  parameter BANKS = 8;
  parameter ROWS = 2048;

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  `include "kp_records.vh"
  // verilator lint_on UNUSEDPARAM

  localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam ROW_W = $clog2(ROWS);
  localparam CELL_W = BANK_W + ROW_W;
  localparam DESC_LEN_LSB = KP_PD_META_LSB;
  localparam DESC_APRIO_LSB = KP_PD_META_LSB + KP_HM_APRIO_LSB - KP_HM_LEN_LSB;
  localparam REM_W = KP_LEN_W + 1;
  localparam [REM_W-1:0] CELL_BYTES = 15'd64;
  localparam [REM_W-1:0] FCS_BYTES = 4;

  input wire clk;
  input wire rst_n;
  input wire scan_en;
  input wire wk_pkt_valid;
  input wire [KP_QID_W-1:0] wk_pkt_qid;
  input wire [CELL_W-1:0] wk_pkt_head;
  input wire [KP_PD_W-1:0] wk_pkt_desc;
  output wire wk_pkt_pop;
  input wire [CELL_W-1:0] wk_link_data;
  input wire [BANKS-1:0] wk_link_full;
  output wire [BANKS-1:0] wk_link_en;
  output wire [ROW_W-1:0] wk_link_row;
  input wire sc_rd_room;
  input wire bf_rd_ready;
  output wire lk_rd_valid;
  output wire [CELL_W-1:0] lk_rd_cell;
  output wire [KP_RS_W-1:0] lk_rd_side;
  output wire [KP_RL_W-1:0] lk_rd_rl;
  output wire wk_busy;

  reg active_q;
  reg [CELL_W-1:0] cell_q;
  reg follow_q;
  reg [REM_W-1:0] rem_q;
  reg first_q;
  reg [KP_QID_W-1:0] qid_q;
  reg [KP_PD_W-1:0] desc_q;

  // the next cell comes straight from the link ram after a taken read
  wire [CELL_W-1:0] cur_cell = follow_q ? wk_link_data : cell_q;
  wire [BANK_W-1:0] bank = cur_cell[CELL_W-1:ROW_W];
  wire last = rem_q <= CELL_BYTES;
  wire blocked = !last && wk_link_full[bank];
  wire present = active_q && sc_rd_room && !blocked;
  wire taken = present && bf_rd_ready;
  wire finish = taken && last;
  wire load = wk_pkt_valid && (!active_q || finish);

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      assign wk_link_en[b] = present && !last && (bank == b);
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active_q <= 1'b0;
      follow_q <= 1'b0;
      rem_q <= {REM_W{1'b0}};
      first_q <= 1'b0;
    end else if (load) begin
      active_q <= 1'b1;
      follow_q <= 1'b0;
      rem_q <= {1'b0, wk_pkt_desc[DESC_LEN_LSB+:KP_LEN_W]} + FCS_BYTES;
      first_q <= 1'b1;
    end else begin
      if (finish) begin
        active_q <= 1'b0;
      end
      follow_q <= taken && !last;
      if (taken) begin
        rem_q   <= rem_q - CELL_BYTES;
        first_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (load) begin
      cell_q <= wk_pkt_head;
      qid_q  <= wk_pkt_qid;
    end else begin
      cell_q <= cur_cell;
    end
  end

  // packet record, loaded once per packet
  wire desc_clk;
  kp_clock_gate u_desc_gate (
      .clk(clk),
      .gate_en(load),
      .test_en(scan_en),
      .gate_clk(desc_clk)
  );

  always @(posedge desc_clk) begin
    desc_q <= wk_pkt_desc;
  end

  // read sideband
  wire [KP_HM_META_W-1:0] meta = {
    desc_q[KP_PD_META_LSB+:KP_PD_META_W], qid_q[KP_PRIO_W-1:0], qid_q[KP_PRIO_W+:KP_PORT_W]
  };
  wire [KP_CELL_BYTES_W-1:0] bytes = last ? rem_q[KP_CELL_BYTES_W-1:0] : KP_CELL_BYTES[KP_CELL_BYTES_W-1:0];

  assign lk_rd_side[KP_RS_FIRST] = first_q;
  assign lk_rd_side[KP_RS_LAST] = last;
  assign lk_rd_side[KP_RS_BYTES_LSB+:KP_CELL_BYTES_W] = bytes;
  assign lk_rd_side[KP_RS_META_LSB+:KP_HM_META_W] = meta;
  assign lk_rd_side[KP_RS_IPV_LSB+:2] = desc_q[KP_PD_IPV_LSB+:2];
  assign lk_rd_side[KP_RS_L3OFF_LSB+:KP_L3OFF_W] = desc_q[KP_PD_L3OFF_LSB+:KP_L3OFF_W];
  assign lk_rd_side[KP_RS_ENQD_LSB+:KP_DEPTH_W] = desc_q[KP_PD_ENQD_LSB+:KP_DEPTH_W];
  assign lk_rd_rl[KP_RL_PORT_LSB+:KP_PORT_W] = qid_q[KP_PRIO_W+:KP_PORT_W];
  assign lk_rd_rl[KP_RL_APRIO_LSB+:KP_PRIO_W] = desc_q[DESC_APRIO_LSB+:KP_PRIO_W];
  assign lk_rd_rl[KP_RL_CARVE] = desc_q[KP_PD_CARVE];

  assign wk_pkt_pop = load;
  assign wk_link_row = cur_cell[ROW_W-1:0];
  assign lk_rd_valid = present;
  assign lk_rd_cell = cur_cell;
  assign wk_busy = active_q;

endmodule
