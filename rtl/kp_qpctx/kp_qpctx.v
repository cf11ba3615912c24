module kp_qpctx (
    clk,
    rst_n,
    scan_en,
    pa_he_valid,
    pa_he_data,
    qc_overrun,
    lk_unch_valid,
    lk_unch_data,
    qc_unch_ready,
    sc_cr_valid,
    sc_cr_data,
    qc_cr_ready,
    cs_qp_req_valid,
    cs_qp_req_write,
    cs_qp_req_idx,
    cs_qp_req_data,
    qc_reg_ready,
    qc_reg_rsp_valid,
    qc_reg_rsp_data,
    qc_init_done,
    cs_cnp_interval,
    cs_now_us,
    ad_admit_s2,
    ad_carve_s2,
    ec_cnp_set_s3,
    qc_he_valid_s1,
    qc_he_data_s1,
    qc_he_valid_s2,
    qc_he_data_s2,
    qc_known_s2,
    qc_occ_s2,
    qc_qp_over_s2,
    qc_he_valid_s3,
    qc_he_data_s3,
    qc_known_s3,
    qc_gen_s3,
    qc_qprio_s3,
    qc_cnp_ok_s3,
    qc_gev,
    qc_busy
);

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  `include "kp_records.vh"
  `include "kp_stats.vh"
  // verilator lint_on UNUSEDPARAM

  localparam OP_W = 3;
  localparam [OP_W-1:0] OP_HDR = 3'd0;
  localparam [OP_W-1:0] OP_UNCH = 3'd1;
  localparam [OP_W-1:0] OP_CREDIT = 3'd2;
  localparam [OP_W-1:0] OP_READ = 3'd3;
  localparam [OP_W-1:0] OP_WRITE = 3'd4;
  localparam [OP_W-1:0] OP_SWEEP = 3'd5;

  localparam ARG_W = KP_QP_ENTRY_W;
  localparam CNP_W = 1 + KP_CNP_TIME_W;
  localparam STATIC_W = KP_QE_OCC_LSB;
  localparam PHASE_W = 4;
  localparam [PHASE_W-1:0] PHASE_SLOT = 4'd15;
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_UNCH = 2'd0;
  localparam [KIND_W-1:0] KIND_CREDIT = 2'd1;
  localparam [KIND_W-1:0] KIND_REG = 2'd2;
  localparam [KIND_W-1:0] KIND_SWEEP = 2'd3;
  localparam HQ_DEPTH = 4;
  localparam HQ_CNT_W = 3;
  localparam [KP_QE_OCC_W-1:0] OCC_MAX = {KP_QE_OCC_W{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire scan_en;
  input wire pa_he_valid;
  input wire [KP_HE_W-1:0] pa_he_data;
  output wire qc_overrun;
  input wire lk_unch_valid;
  input wire [KP_UN_W-1:0] lk_unch_data;
  output wire qc_unch_ready;
  input wire sc_cr_valid;
  input wire [KP_CR_W-1:0] sc_cr_data;
  output wire qc_cr_ready;
  input wire cs_qp_req_valid;
  input wire cs_qp_req_write;
  input wire [KP_QP_IDX_W-1:0] cs_qp_req_idx;
  input wire [KP_QP_ENTRY_W-1:0] cs_qp_req_data;
  output wire qc_reg_ready;
  output wire qc_reg_rsp_valid;
  output wire [KP_QP_ENTRY_W-1:0] qc_reg_rsp_data;
  output wire qc_init_done;
  input wire [KP_CNP_TIME_W-1:0] cs_cnp_interval;
  // the entry keeps the time modulo 8192, so the upper bits are not used
  // verilator lint_off UNUSEDSIGNAL
  input wire [KP_TIME_W-1:0] cs_now_us;
  // verilator lint_on UNUSEDSIGNAL
  input wire ad_admit_s2;
  input wire ad_carve_s2;
  input wire ec_cnp_set_s3;
  output wire qc_he_valid_s1;
  output wire [KP_HE_W-1:0] qc_he_data_s1;
  output wire qc_he_valid_s2;
  output wire [KP_HE_W-1:0] qc_he_data_s2;
  output wire qc_known_s2;
  output wire [KP_QE_OCC_W-1:0] qc_occ_s2;
  output wire qc_qp_over_s2;
  output wire qc_he_valid_s3;
  output wire [KP_HE_W-1:0] qc_he_data_s3;
  output wire qc_known_s3;
  output wire [KP_QP_GEN_W-1:0] qc_gen_s3;
  output wire [KP_PRIO_W-1:0] qc_qprio_s3;
  output wire qc_cnp_ok_s3;
  output reg [KP_AD_GEV_W-1:0] qc_gev;
  output wire qc_busy;

  // clear after reset
  reg qc_init_active;
  reg [KP_QP_IDX_W-1:0] qc_init_idx;
  reg qc_init_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qc_init_active <= 1'b1;
      qc_init_idx <= {KP_QP_IDX_W{1'b0}};
      qc_init_done_q <= 1'b0;
    end else if (qc_init_active) begin
      qc_init_idx <= qc_init_idx + 1'b1;
      if (&qc_init_idx) begin
        qc_init_active <= 1'b0;
        qc_init_done_q <= 1'b1;
      end
    end
  end

  assign qc_init_done = qc_init_done_q;

  // reserved slots
  // the last cycle of every 16 is reserved while a side operation waits; the
  // slots belong in turn to rollbacks, credits, register commands and the
  // sweep, and a slot whose owner does not wait goes to another waiting kind
  reg [PHASE_W-1:0] qc_phase;
  reg [KIND_W-1:0] qc_owner;
  reg [KP_QP_IDX_W-1:0] qc_sweep_idx;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qc_phase <= {PHASE_W{1'b0}};
      qc_owner <= KIND_UNCH;
    end else begin
      qc_phase <= qc_phase + 1'b1;
      if (qc_phase == PHASE_SLOT) begin
        qc_owner <= qc_owner + 1'b1;
      end
    end
  end

  wire qc_open = qc_init_done_q;
  wire qc_slot = qc_open && (qc_phase == PHASE_SLOT);
  wire qc_side_wait = lk_unch_valid || sc_cr_valid || cs_qp_req_valid;
  wire qc_owner_wait = (qc_owner == KIND_SWEEP) ||
      ((qc_owner == KIND_UNCH) && lk_unch_valid) ||
      ((qc_owner == KIND_CREDIT) && sc_cr_valid) ||
      ((qc_owner == KIND_REG) && cs_qp_req_valid);
  wire qc_reserved = qc_slot && (qc_owner_wait || qc_side_wait);

  // header events wait here while the pipeline serves a reserved slot
  wire qc_hdr_wait;
  wire [KP_HE_W-1:0] qc_hdr_data;

  // input arbiter
  // A waiting rollback takes turns with header events, so that rollbacks
  // leave at least as fast as the admissions that cause them.
  reg qc_unch_turn_q;
  wire qc_unch_turn = qc_unch_turn_q && lk_unch_valid;
  wire qc_grant_hdr = qc_open && !qc_reserved && qc_hdr_wait && !qc_unch_turn;
  wire qc_side_open = qc_open && (qc_reserved || !qc_hdr_wait || qc_unch_turn);
  wire qc_pick_owner = qc_reserved && qc_owner_wait;
  wire qc_grant_sweep = qc_pick_owner && (qc_owner == KIND_SWEEP);
  wire qc_side_any = qc_side_open && !qc_pick_owner;
  wire qc_grant_unch = (qc_side_any && lk_unch_valid) || (qc_pick_owner && (qc_owner == KIND_UNCH));
  wire qc_grant_cr = (qc_side_any && !lk_unch_valid && sc_cr_valid) ||
      (qc_pick_owner && (qc_owner == KIND_CREDIT));
  wire qc_grant_reg = (qc_side_any && !lk_unch_valid && !sc_cr_valid && cs_qp_req_valid) ||
      (qc_pick_owner && (qc_owner == KIND_REG));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qc_unch_turn_q <= 1'b0;
    end else if (qc_grant_hdr || qc_grant_unch) begin
      qc_unch_turn_q <= qc_grant_hdr;
    end
  end

  assign qc_unch_ready = qc_grant_unch;
  assign qc_cr_ready   = qc_grant_cr;
  assign qc_reg_ready  = qc_grant_reg;

  // An arriving event that is not taken at once is queued. It is dropped when
  // the queue is full and nothing leaves it.
  wire qc_hq_ready;
  wire qc_hq_empty;
  // the count and full flag are watched by the checker only
  // verilator lint_off UNUSEDSIGNAL
  wire [HQ_CNT_W-1:0] qc_hq_count;
  wire qc_hq_full;
  // verilator lint_on UNUSEDSIGNAL

  kp_fifo #(
      .WIDTH (KP_HE_W),
      .DEPTH (HQ_DEPTH),
      .BYPASS(1)
  ) u_hdr_queue (
      .clk(clk),
      .scan_en(scan_en),
      .rst_n(rst_n),
      .wr_valid(pa_he_valid),
      .wr_ready(qc_hq_ready),
      .wr_data(pa_he_data),
      .rd_valid(qc_hdr_wait),
      .rd_ready(qc_grant_hdr),
      .rd_data(qc_hdr_data),
      .count(qc_hq_count),
      .full(qc_hq_full),
      .empty(qc_hq_empty)
  );

  assign qc_overrun = pa_he_valid && !qc_hq_ready;

  // ageing sweep, one entry in each of its slots
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qc_sweep_idx <= {KP_QP_IDX_W{1'b0}};
    end else if (qc_grant_sweep) begin
      qc_sweep_idx <= qc_sweep_idx + 1'b1;
    end
  end

  reg qc_valid_s0;
  reg [OP_W-1:0] qc_op_s0;
  reg [KP_QP_IDX_W-1:0] qc_idx_s0;
  reg [ARG_W-1:0] qc_arg_s0;

  always @(*) begin
    qc_valid_s0 = 1'b1;
    qc_op_s0 = OP_HDR;
    qc_idx_s0 = qc_hdr_data[KP_HE_QPN_LSB+:KP_QP_IDX_W];
    qc_arg_s0 = {ARG_W{1'b0}};
    if (qc_grant_hdr) begin
      qc_op_s0 = OP_HDR;
    end else if (qc_grant_sweep) begin
      qc_op_s0  = OP_SWEEP;
      qc_idx_s0 = qc_sweep_idx;
    end else if (qc_grant_unch) begin
      qc_op_s0 = OP_UNCH;
      qc_idx_s0 = lk_unch_data[KP_UN_QPN_LSB+:KP_QP_IDX_W];
      qc_arg_s0[KP_UN_W-1:0] = lk_unch_data;
    end else if (qc_grant_cr) begin
      qc_op_s0 = OP_CREDIT;
      qc_idx_s0 = sc_cr_data[KP_CR_QPN_LSB+:KP_QP_IDX_W];
      qc_arg_s0[KP_CR_W-1:0] = sc_cr_data;
    end else if (qc_grant_reg) begin
      qc_op_s0  = cs_qp_req_write ? OP_WRITE : OP_READ;
      qc_idx_s0 = cs_qp_req_idx;
      qc_arg_s0 = cs_qp_req_data;
    end else begin
      qc_valid_s0 = 1'b0;
    end
  end

  // pipeline registers
  reg qc_valid_s1;
  reg [OP_W-1:0] qc_op_s1;
  reg [KP_QP_IDX_W-1:0] qc_idx_s1;
  reg [ARG_W-1:0] qc_arg_s1;
  reg [KP_HE_W-1:0] qc_he_s1;

  reg qc_valid_s2;
  reg [OP_W-1:0] qc_op_s2;
  reg [KP_QP_IDX_W-1:0] qc_idx_s2;
  reg [KP_QP_ENTRY_W-1:0] qc_entry_s2;
  reg [KP_HE_W-1:0] qc_he_s2;
  reg [KP_CR_CELLS_W-1:0] qc_cells_s2;
  reg qc_apply_s2;
  reg qc_install_s2;
  reg qc_known_s2_q;

  reg qc_valid_s3;
  reg [OP_W-1:0] qc_op_s3;
  reg [KP_QP_IDX_W-1:0] qc_idx_s3;
  reg [KP_QP_ENTRY_W-1:0] qc_entry_s3;
  reg [KP_HE_W-1:0] qc_he_s3;
  reg qc_install_s3;
  reg qc_known_s3_q;
  reg qc_write_s3;

  reg qc_valid_s4;
  reg [OP_W-1:0] qc_op_s4;
  reg [KP_QP_IDX_W-1:0] qc_idx_s4;
  reg [KP_QP_ENTRY_W-1:0] qc_entry_s4;
  reg qc_write_s4;

  reg qc_valid_s5;
  reg [KP_QP_IDX_W-1:0] qc_idx_s5;
  reg [KP_QP_ENTRY_W-1:0] qc_entry_s5;

  // context memory
  wire [KP_QP_ENTRY_W-1:0] qc_ram_rdata;
  wire qc_ram_we = qc_init_active || (qc_valid_s4 && qc_write_s4);
  wire [KP_QP_IDX_W-1:0] qc_ram_waddr = qc_init_active ? qc_init_idx : qc_idx_s4;
  wire [KP_QP_ENTRY_W-1:0] qc_ram_wdata = qc_init_active ? {KP_QP_ENTRY_W{1'b0}} : qc_entry_s4;

  kp_ram_1r1w #(
      .DEPTH(KP_QP_ENTRIES),
      .WIDTH(KP_QP_ENTRY_W)
  ) u_ram (
      .clk(clk),
      .scan_en(scan_en),
      .wr_en(qc_ram_we),
      .wr_addr(qc_ram_waddr),
      .wr_data(qc_ram_wdata),
      .rd_en(qc_valid_s0),
      .rd_addr(qc_idx_s0),
      .rd_data(qc_ram_rdata)
  );

  // stage clock gates
  wire qc_clk_s1;
  wire qc_clk_s2;
  wire qc_clk_s3;
  wire qc_clk_s4;
  wire qc_clk_s5;

  kp_clock_gate u_gate_s1 (
      .clk(clk),
      .gate_en(qc_valid_s0),
      .test_en(scan_en),
      .gate_clk(qc_clk_s1)
  );

  kp_clock_gate u_gate_s2 (
      .clk(clk),
      .gate_en(qc_valid_s1),
      .test_en(scan_en),
      .gate_clk(qc_clk_s2)
  );

  kp_clock_gate u_gate_s3 (
      .clk(clk),
      .gate_en(qc_valid_s2),
      .test_en(scan_en),
      .gate_clk(qc_clk_s3)
  );

  kp_clock_gate u_gate_s4 (
      .clk(clk),
      .gate_en(qc_valid_s3),
      .test_en(scan_en),
      .gate_clk(qc_clk_s4)
  );

  kp_clock_gate u_gate_s5 (
      .clk(clk),
      .gate_en(qc_valid_s4),
      .test_en(scan_en),
      .gate_clk(qc_clk_s5)
  );

  // stage 0 to 1
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qc_valid_s1 <= 1'b0;
    end else begin
      qc_valid_s1 <= qc_valid_s0;
    end
  end

  always @(posedge qc_clk_s1) begin
    qc_op_s1  <= qc_op_s0;
    qc_idx_s1 <= qc_idx_s0;
    qc_arg_s1 <= qc_arg_s0;
    qc_he_s1  <= qc_hdr_data;
  end

  // stage 1: merge older operations into the entry read
  // every older operation still in flight is compared, including the one
  // that wrote in this operation's read cycle (s5), because the memory
  // returns old data on a same-cycle read and write
  wire qc_hit12 = qc_valid_s2 && (qc_idx_s2 == qc_idx_s1);
  wire qc_hit13 = qc_valid_s3 && (qc_idx_s3 == qc_idx_s1);
  wire qc_hit14 = qc_valid_s4 && (qc_idx_s4 == qc_idx_s1);
  wire qc_hit15 = qc_valid_s5 && (qc_idx_s5 == qc_idx_s1);

  wire [KP_QP_ENTRY_W-1:0] qc_base_s1 = qc_hit14 ? qc_entry_s4 : qc_hit15 ? qc_entry_s5 : qc_ram_rdata;
  wire [STATIC_W-1:0] qc_static_s1 = qc_hit12 ? qc_entry_s2[STATIC_W-1:0] :
      qc_hit13 ? qc_entry_s3[STATIC_W-1:0] : qc_base_s1[STATIC_W-1:0];
  wire [KP_QP_ENTRY_W-1:0] qc_cur_s1 = {qc_base_s1[KP_QP_ENTRY_W-1:STATIC_W], qc_static_s1};

  wire qc_cur_valid_s1 = qc_cur_s1[KP_QE_VALID];
  wire [KP_QP_TAG_W-1:0] qc_cur_tag_s1 = qc_cur_s1[KP_QE_TAG_LSB+:KP_QP_TAG_W];
  wire [KP_QP_GEN_W-1:0] qc_cur_gen_s1 = qc_cur_s1[KP_QE_GEN_LSB+:KP_QP_GEN_W];

  // header lookup
  wire qc_he_roce_s1 = qc_he_s1[KP_HE_ROCE];
  wire [KP_QP_TAG_W-1:0] qc_he_tag_s1 = qc_he_s1[KP_HE_QPN_LSB+KP_QP_IDX_W+:KP_QP_TAG_W];
  wire qc_known_s1 = qc_he_roce_s1 && qc_cur_valid_s1 && (qc_cur_tag_s1 == qc_he_tag_s1);

  // rollback and credit identity
  wire [KP_QP_TAG_W-1:0] qc_unch_tag_s1 = qc_arg_s1[KP_UN_QPN_LSB+KP_QP_IDX_W+:KP_QP_TAG_W];
  wire [KP_QP_GEN_W-1:0] qc_unch_gen_s1 = qc_arg_s1[KP_UN_GEN_LSB+:KP_QP_GEN_W];
  wire [KP_PKT_CELLS_W-1:0] qc_unch_cells_s1 = qc_arg_s1[KP_UN_CELLS_LSB+:KP_PKT_CELLS_W];
  wire [KP_QP_TAG_W-1:0] qc_cr_tag_s1 = qc_arg_s1[KP_CR_QPN_LSB+KP_QP_IDX_W+:KP_QP_TAG_W];
  wire [KP_QP_GEN_W-1:0] qc_cr_gen_s1 = qc_arg_s1[KP_CR_GEN_LSB+:KP_QP_GEN_W];
  wire [KP_CR_CELLS_W-1:0] qc_cr_cells_s1 = qc_arg_s1[KP_CR_CELLS_LSB+:KP_CR_CELLS_W];

  wire qc_unch_ok_s1 = qc_cur_valid_s1 && (qc_cur_tag_s1 == qc_unch_tag_s1) &&
      (qc_cur_gen_s1 == qc_unch_gen_s1);
  wire qc_cr_unknown_s1 = !qc_cur_valid_s1 || (qc_cur_tag_s1 != qc_cr_tag_s1);
  wire qc_cr_genmis_s1 = !qc_cr_unknown_s1 && (qc_cur_gen_s1 != qc_cr_gen_s1);

  // register write
  wire qc_new_valid_s1 = qc_arg_s1[KP_QE_VALID];
  wire [KP_QP_TAG_W-1:0] qc_new_tag_s1 = qc_arg_s1[KP_QE_TAG_LSB+:KP_QP_TAG_W];
  wire qc_install_s1 = qc_new_valid_s1 && (!qc_cur_valid_s1 || (qc_cur_tag_s1 != qc_new_tag_s1));
  wire [KP_QP_GEN_W-1:0] qc_new_gen_s1 = qc_install_s1 ? qc_cur_gen_s1 + 1'b1 : qc_cur_gen_s1;

  reg [KP_QP_ENTRY_W-1:0] qc_next_s1;
  reg [KP_CR_CELLS_W-1:0] qc_cells_s1;
  reg qc_apply_s1;
  reg qc_ev_cr_unknown_s1;
  reg qc_ev_cr_genmis_s1;
  reg qc_ev_unch_genmis_s1;

  always @(*) begin
    qc_next_s1 = qc_cur_s1;
    qc_cells_s1 = {KP_CR_CELLS_W{1'b0}};
    qc_apply_s1 = 1'b0;
    qc_ev_cr_unknown_s1 = 1'b0;
    qc_ev_cr_genmis_s1 = 1'b0;
    qc_ev_unch_genmis_s1 = 1'b0;
    case (qc_op_s1)
      OP_HDR: begin
        qc_cells_s1[KP_PKT_CELLS_W-1:0] = qc_he_s1[KP_HE_CELLS_LSB+:KP_PKT_CELLS_W];
        qc_apply_s1 = qc_known_s1;
      end
      OP_UNCH: begin
        qc_cells_s1[KP_PKT_CELLS_W-1:0] = qc_unch_cells_s1;
        qc_apply_s1 = qc_unch_ok_s1;
        qc_ev_unch_genmis_s1 = !qc_unch_ok_s1;
      end
      OP_CREDIT: begin
        qc_cells_s1 = qc_cr_cells_s1;
        qc_apply_s1 = !qc_cr_unknown_s1 && !qc_cr_genmis_s1;
        qc_ev_cr_unknown_s1 = qc_cr_unknown_s1;
        qc_ev_cr_genmis_s1 = qc_cr_genmis_s1;
      end
      OP_WRITE: begin
        qc_next_s1[KP_QE_VALID] = qc_new_valid_s1;
        qc_next_s1[KP_QE_TAG_LSB+:KP_QP_TAG_W] = qc_new_tag_s1;
        qc_next_s1[KP_QE_GEN_LSB+:KP_QP_GEN_W] = qc_new_gen_s1;
        qc_next_s1[KP_QE_OVR_EN] = qc_arg_s1[KP_QE_OVR_EN];
        qc_next_s1[KP_QE_OVR_PRIO_LSB+:KP_PRIO_W] = qc_arg_s1[KP_QE_OVR_PRIO_LSB+:KP_PRIO_W];
        qc_next_s1[KP_QE_LIMIT_LSB+:KP_QE_LIMIT_W] = qc_arg_s1[KP_QE_LIMIT_LSB+:KP_QE_LIMIT_W];
      end
      default: begin
      end
    endcase
  end

  // credit limit room for this charge: limit - n, negative when n alone exceeds it
  localparam ROOM_W = KP_QE_OCC_W + 2;
  wire [KP_QE_LIMIT_W-1:0] qc_limit_s1 = qc_cur_s1[KP_QE_LIMIT_LSB+:KP_QE_LIMIT_W];
  wire [ROOM_W-1:0] qc_room_s1 = {{(ROOM_W - KP_QE_LIMIT_W) {1'b0}}, qc_limit_s1} -
      {{(ROOM_W - KP_PKT_CELLS_W) {1'b0}}, qc_he_s1[KP_HE_CELLS_LSB+:KP_PKT_CELLS_W]};

  reg [KP_AD_GEV_W-1:0] qc_gev_s2;
  reg [ROOM_W-1:0] qc_room_s2;
  reg qc_limited_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qc_valid_s2 <= 1'b0;
      qc_gev_s2   <= {KP_AD_GEV_W{1'b0}};
    end else begin
      qc_valid_s2 <= qc_valid_s1;
      qc_gev_s2   <= {KP_AD_GEV_W{1'b0}};
      if (qc_valid_s1) begin
        qc_gev_s2[KP_GS_CR_UNKNOWN_QP-1] <= qc_ev_cr_unknown_s1 && (qc_op_s1 == OP_CREDIT);
        qc_gev_s2[KP_GS_CR_GEN_MISMATCH-1] <= qc_ev_cr_genmis_s1 && (qc_op_s1 == OP_CREDIT);
        qc_gev_s2[KP_GS_UNCH_GEN_MISMATCH-1] <= qc_ev_unch_genmis_s1 && (qc_op_s1 == OP_UNCH);
      end
    end
  end

  always @(posedge qc_clk_s2) begin
    qc_op_s2 <= qc_op_s1;
    qc_idx_s2 <= qc_idx_s1;
    qc_entry_s2 <= qc_next_s1;
    qc_he_s2 <= qc_he_s1;
    qc_cells_s2 <= qc_cells_s1;
    qc_apply_s2 <= qc_apply_s1;
    qc_install_s2 <= (qc_op_s1 == OP_WRITE) && qc_install_s1;
    qc_known_s2_q <= (qc_op_s1 == OP_HDR) && qc_known_s1;
    qc_room_s2 <= qc_room_s1;
    qc_limited_s2 <= (qc_limit_s1 != {KP_QE_LIMIT_W{1'b0}});
  end

  // stage 2: occupancy of the two youngest older operations
  wire qc_hit23 = qc_valid_s3 && (qc_idx_s3 == qc_idx_s2);
  wire qc_hit24 = qc_valid_s4 && (qc_idx_s4 == qc_idx_s2);
  wire [KP_QE_OCC_W-1:0] qc_occ_cur_s2 = qc_hit23 ? qc_entry_s3[KP_QE_OCC_LSB+:KP_QE_OCC_W] :
      qc_hit24 ? qc_entry_s4[KP_QE_OCC_LSB+:KP_QE_OCC_W] : qc_entry_s2[KP_QE_OCC_LSB+:KP_QE_OCC_W];

  // credit limit: occ + n > limit, as occ > limit - n
  wire signed [ROOM_W-1:0] qc_room_signed_s2 = qc_room_s2;
  wire signed [ROOM_W-1:0] qc_occ_signed_s2 = {{(ROOM_W - KP_QE_OCC_W) {1'b0}}, qc_occ_cur_s2};

  assign qc_qp_over_s2 = qc_known_s2_q && qc_limited_s2 && (qc_occ_signed_s2 > qc_room_signed_s2);

  // occupancy update
  wire [KP_QE_OCC_W:0] qc_occ_sum_s2 = {1'b0, qc_occ_cur_s2} +
      {{(KP_QE_OCC_W + 1 - KP_PKT_CELLS_W) {1'b0}}, qc_cells_s2[KP_PKT_CELLS_W-1:0]};
  wire [KP_CR_CELLS_W:0] qc_occ_diff_s2 = {{(KP_CR_CELLS_W + 1 - KP_QE_OCC_W) {1'b0}}, qc_occ_cur_s2} -
      {1'b0, qc_cells_s2};
  wire qc_occ_under_s2 = qc_occ_diff_s2[KP_CR_CELLS_W];

  reg [KP_QE_OCC_W-1:0] qc_occ_next_s2;
  reg qc_write_s2;
  reg qc_ev_underflow_s2;

  always @(*) begin
    qc_occ_next_s2 = qc_occ_cur_s2;
    qc_write_s2 = 1'b0;
    qc_ev_underflow_s2 = 1'b0;
    case (qc_op_s2)
      OP_HDR: begin
        if (qc_apply_s2 && ad_admit_s2 && !ad_carve_s2) begin
          qc_occ_next_s2 = qc_occ_sum_s2[KP_QE_OCC_W] ? OCC_MAX : qc_occ_sum_s2[KP_QE_OCC_W-1:0];
          qc_write_s2 = 1'b1;
        end
      end
      OP_UNCH, OP_CREDIT: begin
        if (qc_apply_s2) begin
          qc_occ_next_s2 = qc_occ_under_s2 ? {KP_QE_OCC_W{1'b0}} : qc_occ_diff_s2[KP_QE_OCC_W-1:0];
          qc_write_s2 = 1'b1;
          qc_ev_underflow_s2 = qc_occ_under_s2 && (qc_op_s2 == OP_CREDIT);
        end
      end
      OP_WRITE: begin
        if (qc_install_s2) begin
          qc_occ_next_s2 = {KP_QE_OCC_W{1'b0}};
        end
        qc_write_s2 = 1'b1;
      end
      default: begin
      end
    endcase
  end

  wire [KP_QP_ENTRY_W-1:0] qc_next_s2 = {
    qc_entry_s2[KP_QP_ENTRY_W-1:KP_QE_OCC_LSB+KP_QE_OCC_W],
    qc_occ_next_s2,
    qc_entry_s2[KP_QE_OCC_LSB-1:0]
  };

  // scheduling priority
  wire qc_ovr_en_s2 = qc_entry_s2[KP_QE_OVR_EN];
  wire [KP_PRIO_W-1:0] qc_ovr_prio_s2 = qc_entry_s2[KP_QE_OVR_PRIO_LSB+:KP_PRIO_W];
  wire [KP_PRIO_W-1:0] qc_he_prio_s2 = qc_he_s2[KP_HE_PRIO_LSB+:KP_PRIO_W];
  wire [KP_PRIO_W-1:0] qc_qprio_s2 = (qc_known_s2_q && qc_ovr_en_s2) ? qc_ovr_prio_s2 : qc_he_prio_s2;

  reg [KP_PRIO_W-1:0] qc_qprio_s3_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qc_valid_s3 <= 1'b0;
      qc_gev <= {KP_AD_GEV_W{1'b0}};
    end else begin
      qc_valid_s3 <= qc_valid_s2;
      qc_gev <= qc_gev_s2;
      qc_gev[KP_GS_CR_UNDERFLOW-1] <= qc_valid_s2 && qc_ev_underflow_s2;
      qc_gev[KP_AD_GEV_OVERRUN] <= qc_overrun;
    end
  end

  always @(posedge qc_clk_s3) begin
    qc_op_s3 <= qc_op_s2;
    qc_idx_s3 <= qc_idx_s2;
    qc_entry_s3 <= qc_next_s2;
    qc_he_s3 <= qc_he_s2;
    qc_install_s3 <= qc_install_s2;
    qc_known_s3_q <= qc_known_s2_q;
    qc_write_s3 <= qc_write_s2;
    qc_qprio_s3_q <= qc_qprio_s2;
  end

  // stage 3: cnp fields of the two youngest older operations
  wire qc_hit34 = qc_valid_s4 && (qc_idx_s4 == qc_idx_s3);
  wire qc_hit35 = qc_valid_s5 && (qc_idx_s5 == qc_idx_s3);
  wire [CNP_W-1:0] qc_cnp_cur_s3 = qc_hit34 ? qc_entry_s4[KP_QE_CNP_RECENT+:CNP_W] :
      qc_hit35 ? qc_entry_s5[KP_QE_CNP_RECENT+:CNP_W] : qc_entry_s3[KP_QE_CNP_RECENT+:CNP_W];
  wire qc_recent_s3 = qc_cnp_cur_s3[0];
  wire [KP_CNP_TIME_W-1:0] qc_last_cnp_s3 = qc_cnp_cur_s3[CNP_W-1:1];

  // interval test, modulo the 13-bit time
  wire [KP_CNP_TIME_W-1:0] qc_now_s3 = cs_now_us[KP_CNP_TIME_W-1:0];
  wire [KP_CNP_TIME_W-1:0] qc_elapsed_s3 = qc_now_s3 - qc_last_cnp_s3;
  wire qc_passed_s3 = (qc_elapsed_s3 >= cs_cnp_interval);

  assign qc_cnp_ok_s3 = !qc_recent_s3 || qc_passed_s3;

  reg [CNP_W-1:0] qc_cnp_next_s3;
  reg qc_cnp_write_s3;

  always @(*) begin
    qc_cnp_next_s3  = qc_cnp_cur_s3;
    qc_cnp_write_s3 = 1'b0;
    case (qc_op_s3)
      OP_HDR: begin
        if (ec_cnp_set_s3) begin
          qc_cnp_next_s3  = {qc_now_s3, 1'b1};
          qc_cnp_write_s3 = 1'b1;
        end
      end
      OP_SWEEP: begin
        if (qc_recent_s3 && qc_passed_s3) begin
          qc_cnp_next_s3[0] = 1'b0;
          qc_cnp_write_s3   = 1'b1;
        end
      end
      OP_WRITE: begin
        if (qc_install_s3) begin
          qc_cnp_next_s3 = {CNP_W{1'b0}};
        end
      end
      default: begin
      end
    endcase
  end

  wire [KP_QP_ENTRY_W-1:0] qc_next_s3 = {qc_cnp_next_s3, qc_entry_s3[KP_QE_CNP_RECENT-1:0]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      qc_valid_s4 <= 1'b0;
      qc_valid_s5 <= 1'b0;
    end else begin
      qc_valid_s4 <= qc_valid_s3;
      qc_valid_s5 <= qc_valid_s4;
    end
  end

  always @(posedge qc_clk_s4) begin
    qc_op_s4 <= qc_op_s3;
    qc_idx_s4 <= qc_idx_s3;
    qc_entry_s4 <= qc_next_s3;
    qc_write_s4 <= qc_write_s3 || qc_cnp_write_s3;
  end

  // stage 4 writes the entry back; s5 keeps it for one more cycle
  always @(posedge qc_clk_s5) begin
    qc_idx_s5   <= qc_idx_s4;
    qc_entry_s5 <= qc_entry_s4;
  end

  // register response
  assign qc_reg_rsp_valid = qc_valid_s4 && ((qc_op_s4 == OP_READ) || (qc_op_s4 == OP_WRITE));
  assign qc_reg_rsp_data = qc_entry_s4;

  // stage outputs
  assign qc_he_valid_s2 = qc_valid_s2 && (qc_op_s2 == OP_HDR);
  assign qc_he_data_s2 = qc_he_s2;
  assign qc_known_s2 = qc_known_s2_q;
  assign qc_occ_s2 = qc_occ_cur_s2;
  assign qc_he_valid_s1 = qc_valid_s1 && (qc_op_s1 == OP_HDR);
  assign qc_he_data_s1 = qc_he_s1;
  assign qc_he_valid_s3 = qc_valid_s3 && (qc_op_s3 == OP_HDR);
  assign qc_he_data_s3 = qc_he_s3;
  assign qc_known_s3 = qc_known_s3_q;
  assign qc_gen_s3 = qc_entry_s3[KP_QE_GEN_LSB+:KP_QP_GEN_W];
  assign qc_qprio_s3 = qc_qprio_s3_q;

  // a sweep step is background work and never holds off a Q-Channel stop
  assign qc_busy = qc_init_active || !qc_hq_empty || (qc_valid_s1 && (qc_op_s1 != OP_SWEEP)) ||
      (qc_valid_s2 && (qc_op_s2 != OP_SWEEP)) || (qc_valid_s3 && (qc_op_s3 != OP_SWEEP)) ||
      (qc_valid_s4 && (qc_op_s4 != OP_SWEEP));

endmodule
