module kp_link_queue (
    clk,
    rst_n,
    scan_en,
    bf_bank_sleep,
    bf_bank_awake,
    cm_valid,
    cm_qid,
    cm_head,
    cm_desc,
    sc_deq_valid,
    sc_deq_qid,
    sc_deq_pick,
    lk_deq_ready,
    lk_deq_done,
    lk_deq_qid,
    lk_deq_len,
    lk_q_nonempty,
    wk_pkt_valid,
    wk_pkt_qid,
    wk_pkt_head,
    wk_pkt_desc,
    wk_pkt_pop,
    qu_parity_err,
    qu_busy
);

  parameter NUM_PORTS = 1;
  parameter BANKS = 8;
  parameter ROWS = 2048;
  parameter DESC_BUF_DEPTH = 4;

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  `include "kp_records.vh"
  // verilator lint_on UNUSEDPARAM

  localparam NQ = NUM_PORTS * KP_PRIOS;
  localparam QI_W = $clog2(NQ);
  localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam ROW_W = $clog2(ROWS);
  localparam CELL_W = BANK_W + ROW_W;
  localparam WORD_W = CELL_W + KP_PD_W;
  localparam PKT_W = KP_QID_W + CELL_W + KP_PD_W;
  localparam WALK_DEPTH = 2;
  localparam WC_W = $clog2(WALK_DEPTH + 1);
  localparam [WC_W-1:0] WALK_LIMIT = 2'd1;

  input wire clk;
  input wire rst_n;
  input wire scan_en;
  input wire [BANKS-1:0] bf_bank_sleep;
  input wire [BANKS-1:0] bf_bank_awake;
  input wire cm_valid;
  input wire [KP_QID_W-1:0] cm_qid;
  input wire [CELL_W-1:0] cm_head;
  input wire [KP_PD_W-1:0] cm_desc;
  input wire sc_deq_valid;
  input wire [KP_QID_W-1:0] sc_deq_qid;
  input wire [NQ-1:0] sc_deq_pick;
  output wire lk_deq_ready;
  output wire lk_deq_done;
  output wire [KP_QID_W-1:0] lk_deq_qid;
  output wire [KP_LEN_W-1:0] lk_deq_len;
  output wire [NQ-1:0] lk_q_nonempty;
  output wire wk_pkt_valid;
  output wire [KP_QID_W-1:0] wk_pkt_qid;
  output wire [CELL_W-1:0] wk_pkt_head;
  output wire [KP_PD_W-1:0] wk_pkt_desc;
  input wire wk_pkt_pop;
  output wire [BANKS-1:0] qu_parity_err;
  output wire qu_busy;

  // queue state; the tail packet's descriptor stays here until the next commit
  reg [NQ-1:0] valid_q;
  wire [NQ*CELL_W-1:0] head_all;
  wire [NQ*CELL_W-1:0] tail_head_all;
  wire [NQ*KP_PD_W-1:0] tail_desc_all;
  wire [NQ-1:0] single_all;
  wire [NQ-1:0] fwd_all;
  wire [NQ*BANKS-1:0] read_bank_all;
  wire [NQ-1:0] tail_leave_all;

  reg ready_q;
  reg deq1_valid_q;
  reg deq1_single_q;
  reg [KP_QID_W-1:0] deq1_qid_q;
  reg [CELL_W-1:0] deq1_head_q;
  reg [KP_PD_W-1:0] deq1_desc_q;
  reg [BANK_W-1:0] deq1_bank_q;
  reg done_q;
  reg [KP_QID_W-1:0] done_qid_q;
  reg [KP_LEN_W-1:0] done_len_q;
  reg write_valid_q;
  reg [CELL_W-1:0] write_cell_q;
  reg [WORD_W-1:0] write_word_q;
  reg deq1_fwd_q;
  reg [WORD_W-1:0] deq1_fwd_word_q;

  wire [BANKS*WORD_W-1:0] dr_rd_data;
  wire [BANKS-1:0] dr_near_full;
  wire [BANKS-1:0] dr_busy;

  // dequeue request
  // The heads are picked by the one-hot pick, each bit of which reaches only
  // its own queue, and the queue number selects only what is registered.
  wire [QI_W-1:0] deq_index = sc_deq_qid[QI_W-1:0];
  wire [QI_W-1:0] cm_index = cm_qid[QI_W-1:0];
  wire deq_fire = sc_deq_valid && ready_q;
  reg [CELL_W-1:0] deq_head;
  integer hq;

  always @(*) begin
    deq_head = {CELL_W{1'b0}};
    for (hq = 0; hq < NQ; hq = hq + 1) begin
      deq_head = deq_head | ({CELL_W{sc_deq_pick[hq]}} & head_all[hq*CELL_W+:CELL_W]);
    end
  end

  wire deq_single = |(sc_deq_pick & single_all);
  wire [BANK_W-1:0] deq_bank = deq_head[CELL_W-1:ROW_W];

  // a row whose write still waits in the write register is taken from there, not read
  wire deq_fwd = write_valid_q && (|(sc_deq_pick & fwd_all));

  // descriptor of the dequeued packet, one cycle later
  wire [WORD_W-1:0] desc_word = deq1_fwd_q ? deq1_fwd_word_q : dr_rd_data[deq1_bank_q*WORD_W+:WORD_W];
  wire [CELL_W-1:0] desc_next = desc_word[KP_PD_W+:CELL_W];
  wire [KP_PD_W-1:0] deq1_desc = deq1_single_q ? deq1_desc_q : desc_word[KP_PD_W-1:0];
  wire head_follow = deq1_valid_q && !deq1_single_q;

  // commit: the old tail's descriptor is written unless that tail leaves now
  wire cm_had = valid_q[cm_index];
  wire cm_tail_leaves = |tail_leave_all;
  wire desc_write = cm_valid && cm_had && !cm_tail_leaves;
  wire [CELL_W-1:0] cm_old_tail = tail_head_all[cm_index*CELL_W+:CELL_W];
  wire [BANK_W-1:0] write_bank = write_cell_q[CELL_W-1:ROW_W];

  // the descriptor write reaches its bank a cycle after the commit
  wire write_clk;
  kp_clock_gate u_write_gate (
      .clk(clk),
      .gate_en(desc_write),
      .test_en(scan_en),
      .gate_clk(write_clk)
  );

  always @(posedge write_clk) begin
    write_cell_q <= cm_old_tail;
    write_word_q <= {cm_head, tail_desc_all[cm_index*KP_PD_W+:KP_PD_W]};
  end

  genvar q;
  generate
    for (q = 0; q < NQ; q = q + 1) begin : g_queue
      wire commit = cm_valid && (cm_qid == q);
      wire leave_single = ready_q && sc_deq_pick[q] && single_all[q];
      wire follow = head_follow && (deq1_qid_q == q);
      wire tail_clk;
      reg [CELL_W-1:0] head_q;
      reg [CELL_W-1:0] tail_head_q;
      reg [KP_PD_W-1:0] tail_desc_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q[q] <= 1'b0;
        end else if (commit) begin
          valid_q[q] <= 1'b1;
        end else if (leave_single) begin
          valid_q[q] <= 1'b0;
        end
      end

      always @(posedge clk) begin
        if (commit && (!valid_q[q] || leave_single)) begin
          head_q <= cm_head;
        end else if (follow) begin
          head_q <= desc_next;
        end
      end

      kp_clock_gate u_tail_gate (
          .clk(clk),
          .gate_en(commit),
          .test_en(scan_en),
          .gate_clk(tail_clk)
      );

      always @(posedge tail_clk) begin
        tail_head_q <= cm_head;
        tail_desc_q <= cm_desc;
      end

      assign head_all[q*CELL_W+:CELL_W] = head_q;
      assign tail_head_all[q*CELL_W+:CELL_W] = tail_head_q;
      assign tail_desc_all[q*KP_PD_W+:KP_PD_W] = tail_desc_q;

      // compared per queue so that the dequeue index only picks the result
      assign single_all[q] = head_q == tail_head_q;
      assign fwd_all[q] = head_q == write_cell_q;
      assign tail_leave_all[q] = leave_single && commit;

      // the bank a dequeue of this queue would read, ahead of the pick
      wire needs_read = !single_all[q] && !(write_valid_q && fwd_all[q]);
      wire [BANK_W-1:0] head_bank = head_q[CELL_W-1:ROW_W];
      genvar rb;
      for (rb = 0; rb < BANKS; rb = rb + 1) begin : g_read_bank
        assign read_bank_all[q*BANKS+rb] = needs_read && (head_bank == rb) && sc_deq_pick[q];
      end
    end
  endgenerate

  // read enable of each bank, from the queues' own terms and the dequeue index alone
  reg [BANKS-1:0] bank_read;
  integer rq;
  integer rk;

  always @(*) begin
    bank_read = {BANKS{1'b0}};
    for (rk = 0; rk < BANKS; rk = rk + 1) begin
      for (rq = 0; rq < NQ; rq = rq + 1) begin
        bank_read[rk] = bank_read[rk] | read_bank_all[rq*BANKS+rk];
      end
    end
  end

  // descriptor rams
  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      kp_link_dram #(
          .ROWS(ROWS),
          .WORD_W(WORD_W),
          .BUF_DEPTH(DESC_BUF_DEPTH)
      ) u_dram (
          .clk(clk),
          .scan_en(scan_en),
          .rst_n(rst_n),
          .dr_sleep(bf_bank_sleep[b]),
          .dr_bank_awake(bf_bank_awake[b]),
          .dr_rd_en(ready_q && bank_read[b]),
          .dr_rd_row(deq_head[ROW_W-1:0]),
          .dr_rd_data(dr_rd_data[b*WORD_W+:WORD_W]),
          .dr_wr_en(write_valid_q && (write_bank == b)),
          .dr_wr_row(write_cell_q[ROW_W-1:0]),
          .dr_wr_data(write_word_q),
          .dr_near_full(dr_near_full[b]),
          .dr_parity_err(qu_parity_err[b]),
          .dr_busy(dr_busy[b])
      );
    end
  endgenerate

  // packets handed to the walker
  wire [WC_W-1:0] walk_count;
  /* verilator lint_off UNUSEDSIGNAL */
  wire walk_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [PKT_W-1:0] walk_data;

  /* verilator lint_off UNUSEDSIGNAL */
  wire walk_full;
  wire walk_empty;
  /* verilator lint_on UNUSEDSIGNAL */

  kp_fifo #(
      .WIDTH(PKT_W),
      .DEPTH(WALK_DEPTH)
  ) u_walk (
      .clk(clk),
      .scan_en(scan_en),
      .rst_n(rst_n),
      .wr_valid(deq1_valid_q),
      .wr_ready(walk_ready),
      .wr_data({deq1_qid_q, deq1_head_q, deq1_desc}),
      .rd_valid(wk_pkt_valid),
      .rd_ready(wk_pkt_pop),
      .rd_data(walk_data),
      .count(walk_count),
      .full(walk_full),
      .empty(walk_empty)
  );

  wire [WC_W-1:0] walk_next = walk_count + {{(WC_W - 1) {1'b0}}, deq1_valid_q}
                            - {{(WC_W - 1) {1'b0}}, wk_pkt_pop && wk_pkt_valid};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= 1'b0;
      deq1_valid_q <= 1'b0;
      done_q <= 1'b0;
      done_qid_q <= {KP_QID_W{1'b0}};
      done_len_q <= {KP_LEN_W{1'b0}};
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= desc_write;
      ready_q <= !deq_fire && (walk_next <= WALK_LIMIT) && !(|dr_near_full);
      deq1_valid_q <= deq_fire;
      done_q <= deq1_valid_q;
      if (deq1_valid_q) begin
        done_qid_q <= deq1_qid_q;
        done_len_q <= deq1_desc[KP_PD_META_LSB+:KP_LEN_W];
      end
    end
  end

  // dequeued packet, one cycle on
  wire deq1_clk;
  kp_clock_gate u_deq1_gate (
      .clk(clk),
      .gate_en(deq_fire),
      .test_en(scan_en),
      .gate_clk(deq1_clk)
  );

  always @(posedge deq1_clk) begin
    deq1_single_q <= deq_single;
    deq1_qid_q <= sc_deq_qid;
    deq1_head_q <= deq_head;
    deq1_desc_q <= tail_desc_all[deq_index*KP_PD_W+:KP_PD_W];
    deq1_bank_q <= deq_bank;
    deq1_fwd_q <= deq_fwd;
    deq1_fwd_word_q <= write_word_q;
  end

  assign lk_deq_ready = ready_q;
  assign lk_deq_done = done_q;
  assign lk_deq_qid = done_qid_q;
  assign lk_deq_len = done_len_q;
  assign lk_q_nonempty = valid_q;
  assign wk_pkt_qid = walk_data[CELL_W+KP_PD_W+:KP_QID_W];
  assign wk_pkt_head = walk_data[KP_PD_W+:CELL_W];
  assign wk_pkt_desc = walk_data[KP_PD_W-1:0];
  assign qu_busy = write_valid_q || deq1_valid_q || wk_pkt_valid || (|dr_busy);

endmodule
