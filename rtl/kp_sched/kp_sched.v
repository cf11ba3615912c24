module kp_sched (
  clk,
  rst_n,
  scan_en,
  lk_q_nonempty,
  sc_deq_valid,
  sc_deq_qid,
  sc_deq_pick,
  lk_deq_ready,
  lk_deq_done,
  lk_deq_qid,
  lk_deq_len,
  sc_rd_room,
  lk_rd_valid,
  lk_rd_side,
  bf_rd_ready,
  bf_rd_fire,
  bf_rd_rl,
  bf_out_valid,
  bf_out_data,
  bf_out_side,
  bf_out_ecc_err,
  ad_pp_occ_all,
  cs_strict_mask,
  cs_drr_quantum,
  cs_qstopped,
  cs_telem_en,
  host_tdata,
  host_tkeep,
  host_tvalid,
  host_tready,
  host_tlast,
  host_tuser,
  cr_tdata,
  cr_tvalid,
  cr_tready,
  sc_cr_valid,
  sc_cr_data,
  qc_cr_ready,
  sc_ev_host_pkt,
  sc_busy
);

  parameter NUM_PORTS = 1;

  // verilator lint_off UNUSEDPARAM
`include "kp_params.vh"
`include "kp_records.vh"
  // verilator lint_on UNUSEDPARAM

  localparam NQ = NUM_PORTS * KP_PRIOS;

  input wire clk;
  input wire rst_n;
  input wire scan_en;

  // queues and dequeue
  input wire [NQ-1:0] lk_q_nonempty;
  output wire sc_deq_valid;
  output wire [KP_QID_W-1:0] sc_deq_qid;
  output wire [NQ-1:0] sc_deq_pick;
  input wire lk_deq_ready;
  input wire lk_deq_done;
  input wire [KP_QID_W-1:0] lk_deq_qid;
  input wire [KP_LEN_W-1:0] lk_deq_len;

  // cell reads
  output wire sc_rd_room;
  input wire lk_rd_valid;
  // the depth stage reads only the first flag and the length field
  // verilator lint_off UNUSEDSIGNAL
  input wire [KP_RS_W-1:0] lk_rd_side;
  // verilator lint_on UNUSEDSIGNAL
  input wire bf_rd_ready;
  input wire bf_rd_fire;
  input wire [KP_RL_W-1:0] bf_rd_rl;
  input wire bf_out_valid;
  input wire [KP_CELL_W-1:0] bf_out_data;
  input wire [KP_RS_W-1:0] bf_out_side;
  input wire bf_out_ecc_err;

  // whole occupancy per queue, for the dequeue depth
  input wire [NQ*KP_CNT_W-1:0] ad_pp_occ_all;

  // configuration
  input wire [KP_PRIOS-1:0] cs_strict_mask;
  input wire [KP_PRIOS*16-1:0] cs_drr_quantum;
  input wire cs_qstopped;
  input wire [NUM_PORTS-1:0] cs_telem_en;

  // host packets
  output wire [KP_HOST_W-1:0] host_tdata;
  output wire [KP_HOST_KEEP_W-1:0] host_tkeep;
  output wire host_tvalid;
  input wire host_tready;
  output wire host_tlast;
  output wire [KP_HOST_USER_W-1:0] host_tuser;

  // credit return
  input wire [KP_CR_W-1:0] cr_tdata;
  input wire cr_tvalid;
  output wire cr_tready;
  output wire sc_cr_valid;
  output wire [KP_CR_W-1:0] sc_cr_data;
  input wire qc_cr_ready;

  // status
  output wire sc_ev_host_pkt;
  output wire sc_busy;

  wire sc_arb_busy;
  wire sc_tm_valid;
  wire sc_tm_en;
  wire [KP_DEPTH_W-1:0] sc_tm_deq;
  wire sc_fmt_wr_valid;
  wire [KP_CELL_W-1:0] sc_fmt_wr_data;
  wire [KP_CELL_BYTES_W-1:0] sc_fmt_wr_bytes;
  wire sc_fmt_wr_last;
  wire [KP_HOST_USER_W-1:0] sc_fmt_wr_user;
  wire sc_fmt_drop;
  wire sc_obuf_pkt;
  wire sc_obuf_busy;

  // queue arbiter
  kp_sched_arb #(
    .NUM_PORTS(NUM_PORTS)
  ) u_arb (
    .clk(clk),
    .rst_n(rst_n),
    .lk_q_nonempty(lk_q_nonempty),
    .lk_deq_ready(lk_deq_ready),
    .lk_deq_done(lk_deq_done),
    .lk_deq_qid(lk_deq_qid),
    .lk_deq_len(lk_deq_len),
    .cs_strict_mask(cs_strict_mask),
    .cs_drr_quantum(cs_drr_quantum),
    .sc_deq_valid(sc_deq_valid),
    .sc_deq_qid(sc_deq_qid),
    .sc_deq_pick(sc_deq_pick),
    .sc_arb_busy(sc_arb_busy)
  );

  // dequeue depth, sampled at each packet's first cell read
  kp_sched_depth #(
    .NUM_PORTS(NUM_PORTS)
  ) u_depth (
    .clk(clk),
    .rst_n(rst_n),
    .scan_en(scan_en),
    .lk_rd_valid(lk_rd_valid),
    .lk_rd_first(lk_rd_side[KP_RS_FIRST]),
    .lk_rd_len(lk_rd_side[KP_RS_META_LSB+KP_HM_LEN_LSB+:KP_LEN_W]),
    .bf_rd_ready(bf_rd_ready),
    .bf_rd_fire(bf_rd_fire),
    .bf_rd_rl(bf_rd_rl),
    .ad_pp_occ_all(ad_pp_occ_all),
    .cs_telem_en(cs_telem_en),
    .sc_tm_valid(sc_tm_valid),
    .sc_tm_en(sc_tm_en),
    .sc_tm_deq(sc_tm_deq)
  );

  // beat format
  kp_sched_fmt u_fmt (
    .clk(clk),
    .scan_en(scan_en),
    .rst_n(rst_n),
    .bf_out_valid(bf_out_valid),
    .bf_out_data(bf_out_data),
    .bf_out_side(bf_out_side),
    .bf_out_ecc_err(bf_out_ecc_err),
    .sc_tm_valid(sc_tm_valid),
    .sc_tm_en(sc_tm_en),
    .sc_tm_deq(sc_tm_deq),
    .sc_fmt_wr_valid(sc_fmt_wr_valid),
    .sc_fmt_wr_data(sc_fmt_wr_data),
    .sc_fmt_wr_bytes(sc_fmt_wr_bytes),
    .sc_fmt_wr_last(sc_fmt_wr_last),
    .sc_fmt_wr_user(sc_fmt_wr_user),
    .sc_fmt_drop(sc_fmt_drop)
  );

  // output buffer and host stage
  kp_sched_obuf u_obuf (
    .clk(clk),
    .scan_en(scan_en),
    .rst_n(rst_n),
    .sc_fmt_wr_valid(sc_fmt_wr_valid),
    .sc_fmt_wr_data(sc_fmt_wr_data),
    .sc_fmt_wr_bytes(sc_fmt_wr_bytes),
    .sc_fmt_wr_last(sc_fmt_wr_last),
    .sc_fmt_wr_user(sc_fmt_wr_user),
    .sc_fmt_drop(sc_fmt_drop),
    .sc_rd_take(lk_rd_valid && bf_rd_ready),
    .sc_rd_room(sc_rd_room),
    .host_tdata(host_tdata),
    .host_tkeep(host_tkeep),
    .host_tvalid(host_tvalid),
    .host_tready(host_tready),
    .host_tlast(host_tlast),
    .host_tuser(host_tuser),
    .sc_obuf_pkt(sc_obuf_pkt),
    .sc_obuf_busy(sc_obuf_busy)
  );

  // credit intake
  kp_sched_cr u_cr (
    .clk(clk),
    .rst_n(rst_n),
    .cs_qstopped(cs_qstopped),
    .cr_tdata(cr_tdata),
    .cr_tvalid(cr_tvalid),
    .cr_tready(cr_tready),
    .sc_cr_valid(sc_cr_valid),
    .sc_cr_data(sc_cr_data),
    .qc_cr_ready(qc_cr_ready)
  );

  assign sc_ev_host_pkt = sc_obuf_pkt;
  assign sc_busy = sc_arb_busy || sc_obuf_busy || sc_cr_valid;

endmodule
