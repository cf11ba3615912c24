module kp_link (
    clk,
    rst_n,
    scan_en,
    bf_wr_valid,
    bf_wr_write,
    bf_wr_cell,
    bf_wr_port,
    bf_wr_first,
    bf_wr_last,
    bf_wr_bytes,
    bf_wr_err,
    bf_wr_nofree,
    lk_port_rej,
    lk_fl_avail,
    lk_fl_head,
    lk_bank_free_nz,
    lk_bank_live,
    bf_bank_sleep,
    bf_bank_awake,
    ad_dec_valid,
    ad_dec_data,
    ic_vd_valid,
    ic_vd_data,
    sc_deq_valid,
    sc_deq_qid,
    sc_deq_pick,
    lk_deq_ready,
    lk_deq_done,
    lk_deq_qid,
    lk_deq_len,
    sc_rd_room,
    lk_rd_valid,
    lk_rd_cell,
    lk_rd_side,
    lk_rd_rl,
    bf_rd_ready,
    bf_rd_fire,
    bf_rd_cell,
    bf_rd_rl,
    lk_q_nonempty,
    lk_rel0_valid,
    lk_rel0_qid,
    lk_rel0_carve,
    lk_rel1_valid,
    lk_rel1_qid,
    lk_rel1_cells,
    lk_rel1_carve,
    lk_unch_valid,
    lk_unch_data,
    qc_unch_ready,
    lk_held_cells,
    lk_used_cells,
    lk_int_parity,
    lk_busy
);

  parameter NUM_PORTS = 1;
  parameter BANKS = 8;
  parameter ROWS = 2048;
  parameter PEND_DEPTH = 16;
  parameter DEC_DEPTH = 32;
  parameter LOG_DEPTH = 1024;

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  `include "kp_cell.vh"
  `include "kp_records.vh"
  // verilator lint_on UNUSEDPARAM

  localparam NQ = NUM_PORTS * KP_PRIOS;
  localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam ROW_W = $clog2(ROWS);
  localparam CELL_W = BANK_W + ROW_W;
  localparam CC_W = KP_PKT_CELLS_W;
  localparam DEC_ST_W = KP_DEC_W - KP_DEC_ADMIT;
  localparam [KP_LEN_W-1:0] FCS_BYTES = 4;
  localparam [31:0] LAST_PORT_32 = NUM_PORTS - 1;
  localparam [KP_PORT_W-1:0] LAST_PORT = LAST_PORT_32[KP_PORT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire scan_en;

  // write stage
  input wire bf_wr_valid;
  input wire bf_wr_write;
  input wire [CELL_W-1:0] bf_wr_cell;
  input wire [KP_PORT_W-1:0] bf_wr_port;
  input wire bf_wr_first;
  input wire bf_wr_last;
  input wire [KP_CELL_BYTES_W-1:0] bf_wr_bytes;
  input wire [KP_CERR_W-1:0] bf_wr_err;
  input wire bf_wr_nofree;
  output wire [NUM_PORTS-1:0] lk_port_rej;
  output wire [BANKS-1:0] lk_fl_avail;
  output wire [BANKS*ROW_W-1:0] lk_fl_head;
  output wire [BANKS-1:0] lk_bank_free_nz;
  output wire [BANKS-1:0] lk_bank_live;
  input wire [BANKS-1:0] bf_bank_sleep;
  input wire [BANKS-1:0] bf_bank_awake;

  // decisions and verdicts
  input wire ad_dec_valid;
  input wire [KP_DEC_W-1:0] ad_dec_data;
  input wire ic_vd_valid;
  input wire [KP_VD_W-1:0] ic_vd_data;

  // dequeue and read
  input wire sc_deq_valid;
  input wire [KP_QID_W-1:0] sc_deq_qid;
  input wire [NQ-1:0] sc_deq_pick;
  output wire lk_deq_ready;
  output wire lk_deq_done;
  output wire [KP_QID_W-1:0] lk_deq_qid;
  output wire [KP_LEN_W-1:0] lk_deq_len;
  input wire sc_rd_room;
  output wire lk_rd_valid;
  output wire [CELL_W-1:0] lk_rd_cell;
  output wire [KP_RS_W-1:0] lk_rd_side;
  output wire [KP_RL_W-1:0] lk_rd_rl;
  input wire bf_rd_ready;
  input wire bf_rd_fire;
  input wire [CELL_W-1:0] bf_rd_cell;
  input wire [KP_RL_W-1:0] bf_rd_rl;
  output wire [NQ-1:0] lk_q_nonempty;

  // releases and uncharges
  output wire lk_rel0_valid;
  output wire [KP_QID_W-1:0] lk_rel0_qid;
  output wire lk_rel0_carve;
  output wire lk_rel1_valid;
  output wire [KP_QID_W-1:0] lk_rel1_qid;
  output wire [CC_W-1:0] lk_rel1_cells;
  output wire lk_rel1_carve;
  output wire lk_unch_valid;
  output wire [KP_UN_W-1:0] lk_unch_data;
  input wire qc_unch_ready;

  // status
  output wire [KP_CNT_W-1:0] lk_held_cells;
  output wire [KP_CNT_W-1:0] lk_used_cells;
  output wire lk_int_parity;
  output wire lk_busy;

  // cell fields
  wire [BANK_W-1:0] wr_bank = bf_wr_cell[CELL_W-1:ROW_W];
  wire [BANK_W-1:0] fire_bank = bf_rd_cell[CELL_W-1:ROW_W];

  // per-port chains and pending packets
  wire [NUM_PORTS-1:0] pt_link_en;
  wire [NUM_PORTS*CELL_W-1:0] pt_link_prev;
  wire [NUM_PORTS-1:0] pt_held_inc;
  wire [NUM_PORTS*CC_W-1:0] pt_held_dec;
  wire [NUM_PORTS-1:0] pt_held_void;
  wire [NUM_PORTS-1:0] pt_res_ready;
  wire [NUM_PORTS*CELL_W-1:0] pt_res_head;
  wire [NUM_PORTS*CELL_W-1:0] pt_res_tail;
  wire [NUM_PORTS*CC_W-1:0] pt_res_cells;
  wire [NUM_PORTS*KP_LEN_W-1:0] pt_res_bytes;
  wire [NUM_PORTS-1:0] pt_res_failed;
  wire [NUM_PORTS*DEC_ST_W-1:0] pt_res_dec;
  wire [NUM_PORTS-1:0] pt_res_good;
  wire [NUM_PORTS-1:0] pt_busy;
  wire [NUM_PORTS-1:0] res_pop;

  genvar p;
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_port
      kp_link_port #(
          .CELL_W(CELL_W),
          .PEND_DEPTH(PEND_DEPTH),
          .DEC_DEPTH(DEC_DEPTH)
      ) u_port (
          .clk(clk),
          .scan_en(scan_en),
          .rst_n(rst_n),
          .pt_wr_valid(bf_wr_valid && (bf_wr_port == p)),
          .bf_wr_write(bf_wr_write),
          .bf_wr_cell(bf_wr_cell),
          .bf_wr_first(bf_wr_first),
          .bf_wr_last(bf_wr_last),
          .bf_wr_bytes(bf_wr_bytes),
          .bf_wr_err(bf_wr_err),
          .bf_wr_nofree(bf_wr_nofree),
          .pt_dec_valid(ad_dec_valid && (ad_dec_data[KP_DEC_PORT_LSB+:KP_PORT_W] == p)),
          .ad_dec_data(ad_dec_data),
          .pt_vd_valid(ic_vd_valid && (ic_vd_data[KP_VD_PORT_LSB+:KP_PORT_W] == p)),
          .pt_vd_good(ic_vd_data[KP_VD_GOOD]),
          .pt_res_pop(res_pop[p]),
          .pt_rej(lk_port_rej[p]),
          .pt_link_en(pt_link_en[p]),
          .pt_link_prev(pt_link_prev[p*CELL_W+:CELL_W]),
          .pt_held_inc(pt_held_inc[p]),
          .pt_held_dec(pt_held_dec[p*CC_W+:CC_W]),
          .pt_held_void(pt_held_void[p]),
          .pt_res_ready(pt_res_ready[p]),
          .pt_res_head(pt_res_head[p*CELL_W+:CELL_W]),
          .pt_res_tail(pt_res_tail[p*CELL_W+:CELL_W]),
          .pt_res_cells(pt_res_cells[p*CC_W+:CC_W]),
          .pt_res_bytes(pt_res_bytes[p*KP_LEN_W+:KP_LEN_W]),
          .pt_res_failed(pt_res_failed[p]),
          .pt_res_dec(pt_res_dec[p*DEC_ST_W+:DEC_ST_W]),
          .pt_res_good(pt_res_good[p]),
          .pt_busy(pt_busy[p])
      );
    end
  endgenerate

  // link write of the chain that took this cell, one at most
  reg [CELL_W-1:0] link_prev;
  integer i;
  always @(*) begin
    link_prev = {CELL_W{1'b0}};
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      if (pt_link_en[i]) begin
        link_prev = link_prev | pt_link_prev[i*CELL_W+:CELL_W];
      end
    end
  end
  wire link_wr = |pt_link_en;
  wire [BANK_W-1:0] link_bank = link_prev[CELL_W-1:ROW_W];

  // resolution: one packet a cycle, ports in turn
  wire unch_ready;
  wire [NUM_PORTS-1:0] res_cand;
  wire [NUM_PORTS-1:0] res_back;

  // rollback test of each port's head packet
  // The held count takes it from here. It is formed from the record, so only
  // the pop is late after it.
  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_cand
      wire [DEC_ST_W-1:0] dec = pt_res_dec[p*DEC_ST_W+:DEC_ST_W];
      wire admit = dec[0];
      wire commit = admit && pt_res_good[p] && !pt_res_failed[p];
      wire need_unch = admit && !commit && dec[KP_DEC_QPCHG-KP_DEC_ADMIT] && !dec[KP_DEC_CARVE-KP_DEC_ADMIT];
      assign res_back[p] = !commit && (pt_res_cells[p*CC_W+:CC_W] != {CC_W{1'b0}});

      // a port waits only for an uncharge slot, when its head packet needs one
      assign res_cand[p] = pt_res_ready[p] && (unch_ready || !need_unch);
    end
  endgenerate
  reg [KP_PORT_W-1:0] rr_q;
  reg res_valid;
  reg [KP_PORT_W-1:0] res_port;
  integer k;
  // verilator lint_off UNUSEDSIGNAL
  integer slot;
  // verilator lint_on UNUSEDSIGNAL
  always @(*) begin
    res_valid = 1'b0;
    res_port  = {KP_PORT_W{1'b0}};
    for (k = 2 * NUM_PORTS - 1; k >= 0; k = k - 1) begin
      slot = k % NUM_PORTS;
      if (k >= rr_q && res_cand[slot]) begin
        res_valid = 1'b1;
        res_port  = slot[KP_PORT_W-1:0];
      end
    end
  end

  generate
    for (p = 0; p < NUM_PORTS; p = p + 1) begin : g_pop
      assign res_pop[p] = res_valid && (res_port == p);
    end
  endgenerate

  // the selected port's record, picked by its pop strobe
  reg [CELL_W-1:0] rs_head;
  reg [CELL_W-1:0] rs_tail;
  reg [CC_W-1:0] rs_cells;
  reg [KP_LEN_W-1:0] rs_bytes;
  reg rs_failed;
  reg [DEC_ST_W-1:0] rs_dec;
  reg rs_vd_good;
  always @(*) begin
    rs_head = {CELL_W{1'b0}};
    rs_tail = {CELL_W{1'b0}};
    rs_cells = {CC_W{1'b0}};
    rs_bytes = {KP_LEN_W{1'b0}};
    rs_failed = 1'b0;
    rs_dec = {DEC_ST_W{1'b0}};
    rs_vd_good = 1'b0;
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      if (res_pop[i]) begin
        rs_head = rs_head | pt_res_head[i*CELL_W+:CELL_W];
        rs_tail = rs_tail | pt_res_tail[i*CELL_W+:CELL_W];
        rs_cells = rs_cells | pt_res_cells[i*CC_W+:CC_W];
        rs_bytes = rs_bytes | pt_res_bytes[i*KP_LEN_W+:KP_LEN_W];
        rs_failed = rs_failed | pt_res_failed[i];
        rs_dec = rs_dec | pt_res_dec[i*DEC_ST_W+:DEC_ST_W];
        rs_vd_good = rs_vd_good | pt_res_good[i];
      end
    end
  end
  wire rs_good = rs_vd_good && !rs_failed;
  wire [KP_PORT_W-1:0] rs_port = res_port;

  wire rs_admit = rs_dec[KP_DEC_ADMIT-KP_DEC_ADMIT];
  wire [KP_PRIO_W-1:0] rs_qprio = rs_dec[KP_DEC_QPRIO_LSB-KP_DEC_ADMIT+:KP_PRIO_W];
  wire [KP_PRIO_W-1:0] rs_aprio = rs_dec[KP_DEC_APRIO_LSB-KP_DEC_ADMIT+:KP_PRIO_W];
  wire [CC_W-1:0] rs_charge = rs_dec[KP_DEC_CELLS_LSB-KP_DEC_ADMIT+:CC_W];
  wire rs_roce = rs_dec[KP_DEC_ROCE-KP_DEC_ADMIT];
  wire [KP_QPN_W-1:0] rs_qpn = rs_dec[KP_DEC_QPN_LSB-KP_DEC_ADMIT+:KP_QPN_W];
  wire [KP_QP_GEN_W-1:0] rs_gen = rs_dec[KP_DEC_GEN_LSB-KP_DEC_ADMIT+:KP_QP_GEN_W];
  wire [7:0] rs_opcode = rs_dec[KP_DEC_OPCODE_LSB-KP_DEC_ADMIT+:8];
  wire [23:0] rs_psn = rs_dec[KP_DEC_PSN_LSB-KP_DEC_ADMIT+:24];
  wire rs_cein = rs_dec[KP_DEC_CEIN-KP_DEC_ADMIT];
  wire rs_mark = rs_dec[KP_DEC_MARK-KP_DEC_ADMIT];
  wire [1:0] rs_ipv = rs_dec[KP_DEC_IPV_LSB-KP_DEC_ADMIT+:2];
  wire [KP_L3OFF_W-1:0] rs_l3off = rs_dec[KP_DEC_L3OFF_LSB-KP_DEC_ADMIT+:KP_L3OFF_W];
  wire rs_qpchg = rs_dec[KP_DEC_QPCHG-KP_DEC_ADMIT];
  wire [KP_DEPTH_W-1:0] rs_enqd = rs_dec[KP_DEC_ENQD_LSB-KP_DEC_ADMIT+:KP_DEPTH_W];
  wire rs_carve = rs_dec[KP_DEC_CARVE-KP_DEC_ADMIT];

  wire rs_commit = rs_admit && rs_good;
  wire [CC_W-1:0] rs_excess = (rs_charge > rs_cells) ? rs_charge - rs_cells : {CC_W{1'b0}};
  wire [CC_W-1:0] rs_release = rs_commit ? rs_excess : (rs_admit ? rs_charge : {CC_W{1'b0}});

  // host metadata kept with the packet; port and qprio come back from the queue
  // A carved packet shows a charge of 0 to the host, which returns no credit
  // for it. The surplus and the uncharge take the true charge from the record.
  reg [KP_HM_META_W-1:KP_HM_LEN_LSB] rs_meta;
  always @(*) begin
    rs_meta = {KP_PD_META_W{1'b0}};
    rs_meta[KP_HM_LEN_LSB+:KP_LEN_W] = rs_bytes - FCS_BYTES;
    rs_meta[KP_HM_ROCE] = rs_roce;
    rs_meta[KP_HM_QPN_LSB+:KP_QPN_W] = rs_qpn;
    rs_meta[KP_HM_GEN_LSB+:KP_QP_GEN_W] = rs_gen;
    rs_meta[KP_HM_OPCODE_LSB+:8] = rs_opcode;
    rs_meta[KP_HM_PSN_LSB+:24] = rs_psn;
    rs_meta[KP_HM_CEIN] = rs_cein;
    rs_meta[KP_HM_MARK] = rs_mark;
    rs_meta[KP_HM_CELLS_LSB+:CC_W] = rs_carve ? {CC_W{1'b0}} : rs_charge;
    rs_meta[KP_HM_APRIO_LSB+:KP_PRIO_W] = rs_aprio;
  end

  // descriptor of the packet
  reg [KP_PD_W-1:0] rs_desc;
  always @(*) begin
    rs_desc = {KP_PD_W{1'b0}};
    rs_desc[KP_PD_META_LSB+:KP_PD_META_W] = rs_meta;
    rs_desc[KP_PD_IPV_LSB+:2] = rs_ipv;
    rs_desc[KP_PD_L3OFF_LSB+:KP_L3OFF_W] = rs_l3off;
    rs_desc[KP_PD_ENQD_LSB+:KP_DEPTH_W] = rs_enqd;
    rs_desc[KP_PD_CARVE] = rs_carve;
  end

  // commit stage
  reg cm_valid_q;
  reg [KP_QID_W-1:0] cm_qid_q;
  reg [CELL_W-1:0] cm_head_q;
  reg [KP_PD_W-1:0] cm_desc_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cm_valid_q <= 1'b0;
      rr_q <= {KP_PORT_W{1'b0}};
    end else begin
      cm_valid_q <= res_valid && rs_commit;
      if (res_valid) begin
        rr_q <= (res_port == LAST_PORT) ? {KP_PORT_W{1'b0}} : res_port + 1'b1;
      end
    end
  end

  wire cm_clk;
  kp_clock_gate u_commit_gate (
      .clk(clk),
      .gate_en(res_valid),
      .test_en(scan_en),
      .gate_clk(cm_clk)
  );

  always @(posedge cm_clk) begin
    cm_qid_q  <= {rs_port, rs_qprio};
    cm_head_q <= rs_head;
    cm_desc_q <= rs_desc;
  end

  // rollback and release
  // Every written cell is also logged by port, so a rolled-back packet is
  // freed from the log and never waits for the link rams. Resolution hands
  // each packet that wrote cells to the rollback unit, which never refuses it.
  wire rb_free_valid;
  wire [CELL_W-1:0] rb_free_cell;
  wire rb_parity_err;
  wire rb_busy;
  wire rl_busy;
  wire [BANK_W-1:0] rb_bank = rb_free_cell[CELL_W-1:ROW_W];

  kp_link_roll #(
      .NUM_PORTS(NUM_PORTS),
      .BANKS(BANKS),
      .ROWS(ROWS),
      .LOG_DEPTH(LOG_DEPTH)
  ) u_roll (
      .clk(clk),
      .rst_n(rst_n),
      .scan_en(scan_en),
      .rb_log_valid(bf_wr_valid && bf_wr_write),
      .rb_log_port(bf_wr_port),
      .rb_log_cell(bf_wr_cell),
      .rb_job_valid(res_valid && (rs_cells != {CC_W{1'b0}})),
      .rb_job_port(rs_port),
      .rb_job_back(!rs_commit),
      .rb_job_cells(rs_cells),
      .rb_free_valid(rb_free_valid),
      .rb_free_cell(rb_free_cell),
      .rb_parity_err(rb_parity_err),
      .rb_busy(rb_busy)
  );

  wire [KP_UN_W-1:0] unch_data;
  assign unch_data[KP_UN_QPN_LSB+:KP_QPN_W] = rs_qpn;
  assign unch_data[KP_UN_GEN_LSB+:KP_QP_GEN_W] = rs_gen;
  assign unch_data[KP_UN_CELLS_LSB+:CC_W] = rs_charge;

  kp_link_rel u_rel (
      .clk(clk),
      .scan_en(scan_en),
      .rst_n(rst_n),
      .rl_add_valid(res_valid && (rs_release != {CC_W{1'b0}})),
      .rl_add_qid({rs_port, rs_aprio}),
      .rl_add_cells(rs_release),
      .rl_add_carve(rs_carve),
      .un_push_valid(res_valid && rs_admit && !rs_commit && rs_qpchg && !rs_carve),
      .un_push_ready(unch_ready),
      .un_push_data(unch_data),
      .lk_rel1_valid(lk_rel1_valid),
      .lk_rel1_qid(lk_rel1_qid),
      .lk_rel1_cells(lk_rel1_cells),
      .lk_rel1_carve(lk_rel1_carve),
      .lk_unch_valid(lk_unch_valid),
      .lk_unch_data(lk_unch_data),
      .qc_unch_ready(qc_unch_ready),
      .rl_busy(rl_busy)
  );

  // queues and descriptors
  wire wk_pkt_valid;
  wire [KP_QID_W-1:0] wk_pkt_qid;
  wire [CELL_W-1:0] wk_pkt_head;
  wire [KP_PD_W-1:0] wk_pkt_desc;
  wire wk_pkt_pop;
  wire [BANKS-1:0] qu_parity_err;
  wire qu_busy;

  kp_link_queue #(
      .NUM_PORTS(NUM_PORTS),
      .BANKS(BANKS),
      .ROWS(ROWS)
  ) u_queue (
      .clk(clk),
      .scan_en(scan_en),
      .rst_n(rst_n),
      .bf_bank_sleep(bf_bank_sleep),
      .bf_bank_awake(bf_bank_awake),
      .cm_valid(cm_valid_q),
      .cm_qid(cm_qid_q),
      .cm_head(cm_head_q),
      .cm_desc(cm_desc_q),
      .sc_deq_valid(sc_deq_valid),
      .sc_deq_qid(sc_deq_qid),
      .sc_deq_pick(sc_deq_pick),
      .lk_deq_ready(lk_deq_ready),
      .lk_deq_done(lk_deq_done),
      .lk_deq_qid(lk_deq_qid),
      .lk_deq_len(lk_deq_len),
      .lk_q_nonempty(lk_q_nonempty),
      .wk_pkt_valid(wk_pkt_valid),
      .wk_pkt_qid(wk_pkt_qid),
      .wk_pkt_head(wk_pkt_head),
      .wk_pkt_desc(wk_pkt_desc),
      .wk_pkt_pop(wk_pkt_pop),
      .qu_parity_err(qu_parity_err),
      .qu_busy(qu_busy)
  );

  // walker
  wire [BANKS-1:0] lr_full;
  wire [BANKS-1:0] wk_link_en;
  wire [ROW_W-1:0] wk_link_row;
  wire [BANKS*CELL_W-1:0] lr_walk_data;
  wire wk_busy;
  reg [BANKS-1:0] wk_sel_q;
  reg [CELL_W-1:0] wk_link_data;

  always @(*) begin
    wk_link_data = {CELL_W{1'b0}};
    for (i = 0; i < BANKS; i = i + 1) begin
      if (wk_sel_q[i]) begin
        wk_link_data = wk_link_data | lr_walk_data[i*CELL_W+:CELL_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wk_sel_q <= {BANKS{1'b0}};
    end else begin
      wk_sel_q <= wk_link_en;
    end
  end

  kp_link_walk #(
      .BANKS(BANKS),
      .ROWS (ROWS)
  ) u_walk (
      .clk(clk),
      .scan_en(scan_en),
      .rst_n(rst_n),
      .wk_pkt_valid(wk_pkt_valid),
      .wk_pkt_qid(wk_pkt_qid),
      .wk_pkt_head(wk_pkt_head),
      .wk_pkt_desc(wk_pkt_desc),
      .wk_pkt_pop(wk_pkt_pop),
      .wk_link_data(wk_link_data),
      .wk_link_full(lr_full),
      .wk_link_en(wk_link_en),
      .wk_link_row(wk_link_row),
      .sc_rd_room(sc_rd_room),
      .bf_rd_ready(bf_rd_ready),
      .lk_rd_valid(lk_rd_valid),
      .lk_rd_cell(lk_rd_cell),
      .lk_rd_side(lk_rd_side),
      .lk_rd_rl(lk_rd_rl),
      .wk_busy(wk_busy)
  );

  // per-bank free lists and link rams
  wire [BANKS-1:0] fl_avail_next;
  wire [BANKS-1:0] fl_parity_err;
  wire [BANKS-1:0] fl_busy;
  wire [BANKS-1:0] lr_parity_err;
  wire [BANKS-1:0] lr_busy;

  genvar b;
  generate
    for (b = 0; b < BANKS; b = b + 1) begin : g_bank
      kp_link_free #(
          .ROWS(ROWS)
      ) u_free (
          .clk(clk),
          .scan_en(scan_en),
          .rst_n(rst_n),
          .fl_sleep(bf_bank_sleep[b]),
          .fl_bank_awake(bf_bank_awake[b]),
          .fl_pop(bf_wr_valid && bf_wr_write && (wr_bank == b)),
          .fl_push0_valid(bf_rd_fire && (fire_bank == b)),
          .fl_push0_row(bf_rd_cell[ROW_W-1:0]),
          .fl_push1_valid(rb_free_valid && (rb_bank == b)),
          .fl_push1_row(rb_free_cell[ROW_W-1:0]),
          .fl_avail_next(fl_avail_next[b]),
          .fl_head(lk_fl_head[b*ROW_W+:ROW_W]),
          .fl_live(lk_bank_live[b]),
          .fl_free_nz(lk_bank_free_nz[b]),
          .fl_parity_err(fl_parity_err[b]),
          .fl_busy(fl_busy[b])
      );

      kp_link_lram #(
          .ROWS  (ROWS),
          .CELL_W(CELL_W)
      ) u_lram (
          .clk(clk),
          .scan_en(scan_en),
          .rst_n(rst_n),
          .lr_sleep(bf_bank_sleep[b]),
          .lr_bank_awake(bf_bank_awake[b]),
          .lr_walk_en(wk_link_en[b]),
          .lr_walk_row(wk_link_row),
          .lr_walk_data(lr_walk_data[b*CELL_W+:CELL_W]),
          .lr_wr_en(link_wr && (link_bank == b)),
          .lr_wr_row(link_prev[ROW_W-1:0]),
          .lr_wr_data(bf_wr_cell),
          .lr_full(lr_full[b]),
          .lr_parity_err(lr_parity_err[b]),
          .lr_busy(lr_busy[b])
      );
    end
  endgenerate

  // free flags, registered from the next state of the free lists so that the
  // write bank choice starts from registers
  reg [BANKS-1:0] lk_fl_avail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lk_fl_avail_q <= {BANKS{1'b0}};
    end else begin
      lk_fl_avail_q <= fl_avail_next;
    end
  end

  assign lk_fl_avail = lk_fl_avail_q;

  // cell counters
  reg [KP_CNT_W-1:0] used_q;
  reg [KP_CNT_W-1:0] held_q;
  reg parity_q;

  reg [CC_W-1:0] held_dec;
  always @(*) begin
    held_dec = {CC_W{1'b0}};
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      held_dec = held_dec | pt_held_dec[i*CC_W+:CC_W];
    end
  end

  wire alloc = bf_wr_valid && bf_wr_write;
  // the used count is formed for each net change from the register alone,
  // and the late strobes only pick one
  wire [1:0] used_drop = {1'b0, bf_rd_fire} + {1'b0, rb_free_valid};
  wire used_up = alloc && (used_drop == 2'd0);
  wire used_down1 = alloc ? (used_drop == 2'd2) : (used_drop == 2'd1);
  wire used_down2 = !alloc && (used_drop == 2'd2);
  wire used_same = !used_up && !used_down1 && !used_down2;
  wire [KP_CNT_W-1:0] used_next = ({KP_CNT_W{used_up}} & (used_q + 1'b1))
                                | ({KP_CNT_W{used_same}} & used_q)
                                | ({KP_CNT_W{used_down1}} & (used_q - 1'b1))
                                | ({KP_CNT_W{used_down2}} & (used_q - {{(KP_CNT_W - 2) {1'b0}}, 2'd2}));
  // The write, the rollback free, the result pick and the decrement all
  // settle late. The held count is therefore formed as a carry-select sum: the
  // late terms meet only the low CC_W bits, whose sum with its sign stays
  // within one carry or one borrow (-1, 0 or +1) into the high bits. The low
  // sum is formed for each step of the write and the rollback free (+1, 0 or
  // -1), with and without the decrement, and with and without the cells of a
  // rolled-back admitted packet, which are held again until freed. Those cells
  // are taken from each port's pending record, so the late result pick only
  // selects a sum. Each sum is joined to its high bits ahead, and the strobes
  // only pick a whole count. The void of a packet that starts in this cycle
  // picks last rather than mask an addend.
  localparam HIGH_W = KP_CNT_W - CC_W;

  // whole count from a low sum with its carry and borrow
  function [KP_CNT_W-1:0] held_join;
    input [CC_W+1:0] low;
    input [HIGH_W-1:0] high;
    begin
      held_join = {low[CC_W+1] ? high - 1'b1 : low[CC_W] ? high + 1'b1 : high, low[CC_W-1:0]};
    end
  endfunction

  wire held_inc = |pt_held_inc;
  wire held_void = |pt_held_void;
  wire [HIGH_W-1:0] held_q_high = held_q[KP_CNT_W-1:CC_W];

  // counts without a rollback
  // each sum with the decrement takes it once, as its ones' complement with a carry in
  wire [CC_W+1:0] held_dec_not = ~{2'b00, held_dec};
  wire [CC_W+1:0] held_low_keep = {2'b00, held_q[CC_W-1:0]};
  wire [KP_CNT_W-1:0] held_keep_up = held_join((held_low_keep + 1'b1) + held_dec_not + 1'b1, held_q_high);
  wire [KP_CNT_W-1:0] held_keep_none = held_join(held_low_keep + held_dec_not + 1'b1, held_q_high);
  wire [KP_CNT_W-1:0] held_keep_down = held_join(held_low_keep + held_dec_not, held_q_high);
  wire [KP_CNT_W-1:0] held_keep_void_up = held_join(held_low_keep + 1'b1, held_q_high);
  wire [KP_CNT_W-1:0] held_keep_void_none = held_q;
  wire [KP_CNT_W-1:0] held_keep_void_down = held_join(held_low_keep - 1'b1, held_q_high);

  // counts with the rollback of each port's admitted record, picked by its pop
  reg held_back_en;
  reg [CC_W+1:0] held_low_back;
  reg [KP_CNT_W-1:0] held_back_up;
  reg [KP_CNT_W-1:0] held_back_none;
  reg [KP_CNT_W-1:0] held_back_down;
  reg [KP_CNT_W-1:0] held_back_void_up;
  reg [KP_CNT_W-1:0] held_back_void_none;
  reg [KP_CNT_W-1:0] held_back_void_down;
  always @(*) begin
    held_back_en = 1'b0;
    held_back_up = {KP_CNT_W{1'b0}};
    held_back_none = {KP_CNT_W{1'b0}};
    held_back_down = {KP_CNT_W{1'b0}};
    held_back_void_up = {KP_CNT_W{1'b0}};
    held_back_void_none = {KP_CNT_W{1'b0}};
    held_back_void_down = {KP_CNT_W{1'b0}};
    for (i = 0; i < NUM_PORTS; i = i + 1) begin
      held_low_back = held_low_keep + {2'b00, pt_res_cells[i*CC_W+:CC_W]};
      if (res_pop[i] && res_back[i] && pt_res_dec[i*DEC_ST_W]) begin
        held_back_en = 1'b1;
        held_back_up = held_back_up | held_join((held_low_back + 1'b1) + held_dec_not + 1'b1, held_q_high);
        held_back_none = held_back_none | held_join(held_low_back + held_dec_not + 1'b1, held_q_high);
        held_back_down = held_back_down | held_join(held_low_back + held_dec_not, held_q_high);
        held_back_void_up = held_back_void_up | held_join(held_low_back + 1'b1, held_q_high);
        held_back_void_none = held_back_void_none | held_join(held_low_back, held_q_high);
        held_back_void_down = held_back_void_down | held_join(held_low_back - 1'b1, held_q_high);
      end
    end
  end

  // rollback, void, write and free pick
  wire [KP_CNT_W-1:0] held_up = held_back_en ? held_back_up : held_keep_up;
  wire [KP_CNT_W-1:0] held_none = held_back_en ? held_back_none : held_keep_none;
  wire [KP_CNT_W-1:0] held_down = held_back_en ? held_back_down : held_keep_down;
  wire [KP_CNT_W-1:0] held_void_up = held_back_en ? held_back_void_up : held_keep_void_up;
  wire [KP_CNT_W-1:0] held_void_none = held_back_en ? held_back_void_none : held_keep_void_none;
  wire [KP_CNT_W-1:0] held_void_down = held_back_en ? held_back_void_down : held_keep_void_down;
  wire [KP_CNT_W-1:0] held_pick_up = held_void ? held_void_up : held_up;
  wire [KP_CNT_W-1:0] held_pick_none = held_void ? held_void_none : held_none;
  wire [KP_CNT_W-1:0] held_pick_down = held_void ? held_void_down : held_down;
  wire [KP_CNT_W-1:0] held_free_on = held_inc ? held_pick_none : held_pick_down;
  wire [KP_CNT_W-1:0] held_free_off = held_inc ? held_pick_up : held_pick_none;
  wire [KP_CNT_W-1:0] held_next = rb_free_valid ? held_free_on : held_free_off;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      used_q   <= {KP_CNT_W{1'b0}};
      held_q   <= {KP_CNT_W{1'b0}};
      parity_q <= 1'b0;
    end else begin
      used_q <= used_next;
      held_q <= held_next;
      parity_q <= |{fl_parity_err, lr_parity_err, qu_parity_err, rb_parity_err};
    end
  end

  assign lk_rel0_valid = bf_rd_fire;
  assign lk_rel0_qid = {bf_rd_rl[KP_RL_PORT_LSB+:KP_PORT_W], bf_rd_rl[KP_RL_APRIO_LSB+:KP_PRIO_W]};
  assign lk_rel0_carve = bf_rd_rl[KP_RL_CARVE];
  assign lk_held_cells = held_q;
  assign lk_used_cells = used_q;
  assign lk_int_parity = parity_q;
  assign lk_busy = (|pt_busy) || cm_valid_q || rb_busy || rl_busy || qu_busy || wk_busy
                 || (|fl_busy) || (|lr_busy);

endmodule
