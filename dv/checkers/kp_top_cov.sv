module kp_top_cov #(
    parameter int NUM_PORTS = 1,
    parameter int NQ = 8,
    parameter int BANKS = 8,
    parameter int CELL_IDX_W = 14,
    parameter int BANK_LSB = 11,
    parameter int CNT_W = 15,
    parameter int VD_W = 6,
    parameter int DEC_W = 88,
    parameter int IG_EV_W = 5,
    parameter int AD_EV_W = 6,
    parameter int AD_GEV_W = 5,
    parameter int VD_PORT_LSB = 0,
    parameter int VD_REASON_LSB = 3,
    parameter int DEC_PORT_LSB = 0,
    parameter int DEC_ADMIT = 2,
    parameter int DEC_APRIO_LSB = 6,
    parameter int DEC_CELLS_LSB = 9,
    parameter int DEC_ROCE = 17
) (
    input logic clk,
    input logic rst_n,
    input logic ic_vd_valid,
    input logic [VD_W-1:0] ic_vd_data,
    input logic ad_dec_valid,
    input logic [DEC_W-1:0] ad_dec_data,
    input logic [NQ-1:0] cs_lossless_mask,
    input logic [NUM_PORTS*IG_EV_W-1:0] ig_ev,
    input logic [NUM_PORTS*AD_EV_W-1:0] ad_ev,
    input logic [AD_GEV_W-1:0] ad_gev,
    input logic ad_drop_valid,
    input logic [4:0] ad_drop_qid,
    input logic [1:0] ad_drop_reason,
    input logic ad_int_lossless,
    input logic bf_wr_valid,
    input logic bf_wr_write,
    input logic [CELL_IDX_W-1:0] bf_wr_cell,
    input logic bf_wr_nofree,
    input logic [BANKS-1:0] bf_bank_awake,
    input logic bf_ev_ecc_corr,
    input logic bf_ev_ecc_uncorr,
    input logic [BANKS-1:0] fl_parity_err,
    input logic [BANKS-1:0] lr_parity_err,
    input logic [BANKS-1:0] qu_parity_err,
    input logic lk_int_parity,
    input logic [CNT_W-1:0] lk_used_cells,
    input logic pf_ev_storm,
    input logic commit,
    input logic [NUM_PORTS-1:0] ig_busy,
    input logic [NUM_PORTS-1:0] pfc_tvalid,
    input logic host_tvalid,
    input logic cnp_tvalid,
    input logic cr_tvalid,
    input logic s_axil_awvalid,
    input logic s_axil_arvalid,
    input logic qc_init_done,
    input logic qacceptn,
    input logic qdeny,
    input logic irq
);

  localparam int PRIOS = 8;

  // verdict reasons
  localparam int VR_FCS = 1;
  localparam int VR_OVERSIZE = 2;
  localparam int VR_ABORT = 3;
  localparam int VR_IPCSUM = 4;
  localparam int VR_ICRC = 5;
  localparam int VR_LENGTH = 6;

  // a frame longer than 1,536 bytes is charged more than 24 cells
  localparam int JUMBO_CELLS = 25;

  // frame check drops by the class of the frame's accounting queue
  covergroup cg_check_drop with function sample (int reason, bit lossless);
    cp_reason: coverpoint reason {
      bins fcs = {VR_FCS};
      bins oversize = {VR_OVERSIZE};
      bins abort = {VR_ABORT};
      bins ipcsum = {VR_IPCSUM};
      bins icrc = {VR_ICRC};
      bins length = {VR_LENGTH};
    }
    cp_kind: coverpoint lossless {
      bins lossy = {1'b0};
      bins lossless = {1'b1};
    }
    x_reason_kind: cross cp_reason, cp_kind;
  endgroup

  covergroup cg_icrc_jumbo with function sample (bit admitted);
    cp_admitted: coverpoint admitted {bins written = {1'b1};}
  endgroup

  // queue drop counters by reason and class
  covergroup cg_queue_drop with function sample (int reason, bit lossless);
    cp_reason: coverpoint reason {
      bins pool = {0};
      bins cap = {1};
      bins qp_limit = {2};
      bins dropmode = {3};
    }
    cp_kind: coverpoint lossless {
      bins lossy = {1'b0};
      bins lossless = {1'b1};
    }
  endgroup

  localparam int EV_RUNT = 1;
  localparam int EV_FCS = 2;
  localparam int EV_OVERSIZE = 3;
  localparam int EV_SYNC = 4;
  localparam int EV_OVERFLOW = 5;

  covergroup cg_ingress with function sample (int event_kind);
    cp_event: coverpoint event_kind {
      bins runt = {EV_RUNT};
      bins fcs = {EV_FCS};
      bins oversize = {EV_OVERSIZE};
      bins discard_sync = {EV_SYNC};
      bins overflow = {EV_OVERFLOW};
    }
  endgroup

  localparam int ST_UNKNOWN_QP = 0;
  localparam int ST_CNP_DROP = 1;
  localparam int ST_CR_UNKNOWN_QP = 2;
  localparam int ST_CR_GEN_MISMATCH = 3;
  localparam int ST_CR_UNDERFLOW = 4;
  localparam int ST_UNCH_GEN_MISMATCH = 5;
  localparam int ST_NO_FREE_CELL = 6;
  localparam int ST_OVERRUN = 7;

  covergroup cg_stat_drop with function sample (int event_kind);
    cp_event: coverpoint event_kind {
      bins unknown_qp = {ST_UNKNOWN_QP};
      bins cnp_drop = {ST_CNP_DROP};
      bins cr_unknown_qp = {ST_CR_UNKNOWN_QP};
      bins cr_gen_mismatch = {ST_CR_GEN_MISMATCH};
      bins cr_underflow = {ST_CR_UNDERFLOW};
      bins unch_gen_mismatch = {ST_UNCH_GEN_MISMATCH};
      bins no_free_cell = {ST_NO_FREE_CELL};
      bins overrun = {ST_OVERRUN};
    }
  endgroup

  covergroup cg_interrupt with function sample (int cause);
    cp_cause: coverpoint cause {
      bins lossless_drop = {0};
      bins cr_underflow = {1};
      bins ecc_uncorrectable = {2};
      bins no_free_cell = {3};
      bins storm = {4};
      bins parity_fatal = {5};
      bins irq_raised = {6};
    }
  endgroup

  localparam int ECC_DATA_CORRECTED = 0;
  localparam int ECC_DATA_UNCORRECTABLE = 1;
  localparam int PARITY_FREE_LIST = 2;
  localparam int PARITY_LINK = 3;
  localparam int PARITY_QUEUE = 4;

  // the pointer memories carry parity, which detects and cannot correct
  covergroup cg_ram_error with function sample (int kind);
    cp_kind: coverpoint kind {
      bins data_corrected = {ECC_DATA_CORRECTED};
      bins data_uncorrectable = {ECC_DATA_UNCORRECTABLE};
      bins free_list_parity = {PARITY_FREE_LIST};
      bins link_parity = {PARITY_LINK};
      bins queue_parity = {PARITY_QUEUE};
    }
  endgroup

  covergroup cg_qchannel with function sample (int outcome);
    cp_outcome: coverpoint outcome {
      bins accept = {0};
      bins deny = {1};
      bins resume = {2};
    }
  endgroup

  covergroup cg_commit with function sample (bit traffic);
    cp_traffic: coverpoint traffic {bins under_traffic = {1'b1};}
  endgroup

  localparam int SLEEP_BURST_START = 0;
  localparam int SLEEP_BURST_SPILL = 1;

  covergroup cg_bank_sleep with function sample (int event_kind);
    cp_event: coverpoint event_kind {
      bins burst_start = {SLEEP_BURST_START};
      bins burst_spill = {SLEEP_BURST_SPILL};
    }
  endgroup

  localparam int RST_FRAME_IN = 0;
  localparam int RST_BUFFERED = 1;
  localparam int RST_HOST_OUT = 2;
  localparam int RST_PFC_OUT = 3;
  localparam int RST_CNP_OUT = 4;
  localparam int RST_CREDIT = 5;
  localparam int RST_REGISTER = 6;
  localparam int RST_QP_CLEAR = 7;

  covergroup cg_reset with function sample (int state);
    cp_state: coverpoint state {
      bins frame_in = {RST_FRAME_IN};
      bins buffered = {RST_BUFFERED};
      bins host_out = {RST_HOST_OUT};
      bins pfc_out = {RST_PFC_OUT};
      bins cnp_out = {RST_CNP_OUT};
      bins credit = {RST_CREDIT};
      bins register = {RST_REGISTER};
      bins qp_clear = {RST_QP_CLEAR};
    }
  endgroup

  cg_check_drop u_check_drop = new();
  cg_icrc_jumbo u_icrc_jumbo = new();
  cg_queue_drop u_queue_drop = new();
  cg_ingress u_ingress = new();
  cg_stat_drop u_stat_drop = new();
  cg_interrupt u_interrupt = new();
  cg_ram_error u_ram_error = new();
  cg_qchannel u_qchannel = new();
  cg_commit u_commit = new();
  cg_bank_sleep u_bank_sleep = new();
  cg_reset u_reset = new();

  // Decisions and verdicts of one port come in frame order, each in its own order, so the
  // n-th of each belong to one frame. Whichever comes second samples the pair.
  localparam int SLOTS = 32;

  typedef struct packed {
    logic lossless;
    logic admitted;
    logic jumbo;
  } decision_t;

  decision_t dec_slot[NUM_PORTS][SLOTS];
  int vd_slot[NUM_PORTS][SLOTS];
  int dec_count[NUM_PORTS];
  int vd_count[NUM_PORTS];

  function automatic void sample_frame(int reason, decision_t dec);
    if (reason != 0) u_check_drop.sample(reason, dec.lossless);
    if (reason == VR_ICRC && dec.jumbo && dec.admitted) u_icrc_jumbo.sample(1'b1);
  endfunction

  int dec_port;
  int vd_port;
  decision_t dec_now;

  assign dec_port = int'(ad_dec_data[DEC_PORT_LSB+:2]) % NUM_PORTS;
  assign vd_port = int'(ic_vd_data[VD_PORT_LSB+:2]) % NUM_PORTS;
  assign dec_now.lossless = cs_lossless_mask[(dec_port*PRIOS+int'(ad_dec_data[DEC_APRIO_LSB+:3]))%NQ];
  assign dec_now.admitted = ad_dec_data[DEC_ADMIT];
  assign dec_now.jumbo = ad_dec_data[DEC_ROCE] && (int'(ad_dec_data[DEC_CELLS_LSB+:8]) >= JUMBO_CELLS);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        dec_count[p] <= 0;
        vd_count[p] <= 0;
      end
    end else begin
      if (ad_dec_valid) begin
        if (vd_count[dec_port] > dec_count[dec_port]) begin
          sample_frame(vd_slot[dec_port][dec_count[dec_port]%SLOTS], dec_now);
        end else begin
          dec_slot[dec_port][dec_count[dec_port]%SLOTS] <= dec_now;
        end
        dec_count[dec_port] <= dec_count[dec_port] + 1;
      end
      if (ic_vd_valid) begin
        if (dec_count[vd_port] > vd_count[vd_port]) begin
          sample_frame(int'(ic_vd_data[VD_REASON_LSB+:3]), dec_slot[vd_port][vd_count[vd_port]%SLOTS]);
        end else begin
          vd_slot[vd_port][vd_count[vd_port]%SLOTS] <= int'(ic_vd_data[VD_REASON_LSB+:3]);
        end
        vd_count[vd_port] <= vd_count[vd_port] + 1;
      end
    end
  end

  // events of the statistics and the interrupt causes
  logic irq_q;
  logic qacceptn_q;
  logic qdeny_q;
  logic qstop_q;
  logic burst_q;
  logic asleep_q;
  logic all_asleep;

  assign all_asleep = bf_bank_awake[BANKS-1:1] == '0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int e = EV_RUNT; e <= EV_OVERFLOW; e++) begin
          if (ig_ev[p*IG_EV_W+e]) u_ingress.sample(e);
        end
        if (ad_ev[p*AD_EV_W+0]) u_stat_drop.sample(ST_UNKNOWN_QP);
        if (ad_ev[p*AD_EV_W+5]) u_stat_drop.sample(ST_CNP_DROP);
      end
      for (int g = 0; g < 4; g++) begin
        if (ad_gev[g]) u_stat_drop.sample(ST_CR_UNKNOWN_QP + g);
      end
      if (ad_gev[4]) u_stat_drop.sample(ST_OVERRUN);
      if (bf_wr_nofree) u_stat_drop.sample(ST_NO_FREE_CELL);
      if (ad_drop_valid) u_queue_drop.sample(int'(ad_drop_reason), cs_lossless_mask[int'(ad_drop_qid)%NQ]);

      if (ad_int_lossless) u_interrupt.sample(0);
      if (ad_gev[3]) u_interrupt.sample(1);
      if (bf_ev_ecc_uncorr) u_interrupt.sample(2);
      if (bf_wr_nofree) u_interrupt.sample(3);
      if (pf_ev_storm) u_interrupt.sample(4);
      if (lk_int_parity) u_interrupt.sample(5);
      if (irq && !irq_q) u_interrupt.sample(6);

      if (bf_ev_ecc_corr) u_ram_error.sample(ECC_DATA_CORRECTED);
      if (bf_ev_ecc_uncorr) u_ram_error.sample(ECC_DATA_UNCORRECTABLE);
      if (|fl_parity_err) u_ram_error.sample(PARITY_FREE_LIST);
      if (|lr_parity_err) u_ram_error.sample(PARITY_LINK);
      if (|qu_parity_err) u_ram_error.sample(PARITY_QUEUE);

      if (!qacceptn && qacceptn_q) u_qchannel.sample(0);
      if (qdeny && !qdeny_q) u_qchannel.sample(1);
      if (qacceptn && !qacceptn_q && qstop_q) u_qchannel.sample(2);

      if (commit && lk_used_cells != '0) u_commit.sample(1'b1);

      // The first cell written after every bank but bank 0 fell asleep starts a burst,
      // which spills when a later cell of it lands above bank 0. Banks may wake ahead of
      // that first write, so the sleep is remembered until it.
      if (bf_wr_valid && bf_wr_write && !burst_q && (asleep_q || all_asleep)) begin
        u_bank_sleep.sample(SLEEP_BURST_START);
      end
      if (bf_wr_valid && bf_wr_write && burst_q && bf_wr_cell[CELL_IDX_W-1:BANK_LSB] != '0) begin
        u_bank_sleep.sample(SLEEP_BURST_SPILL);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_q <= 1'b0;
      qacceptn_q <= 1'b0;
      qdeny_q <= 1'b0;
      qstop_q <= 1'b0;
      burst_q <= 1'b0;
      asleep_q <= 1'b0;
    end else begin
      irq_q <= irq;
      qacceptn_q <= qacceptn;
      qdeny_q <= qdeny;
      // the exit that follows a reset is not a resume from an accepted stop
      if (!qacceptn && qacceptn_q) qstop_q <= 1'b1;
      else if (qacceptn) qstop_q <= 1'b0;
      if (bf_wr_valid && bf_wr_write && (asleep_q || all_asleep)) burst_q <= 1'b1;
      else if (lk_used_cells == '0 && !bf_wr_valid) burst_q <= 1'b0;
      if (bf_wr_valid && bf_wr_write) asleep_q <= 1'b0;
      else if (all_asleep) asleep_q <= 1'b1;
    end
  end

  // What was in flight at the clock edge before a reset. The flags start clear, so the
  // reset at time zero finds nothing in flight whatever the random start values.
  logic [7:0] busy_q;

  initial busy_q = '0;

  always @(posedge clk) begin
    busy_q[RST_FRAME_IN] <= |ig_busy;
    busy_q[RST_BUFFERED] <= lk_used_cells != '0;
    busy_q[RST_HOST_OUT] <= host_tvalid;
    busy_q[RST_PFC_OUT] <= |pfc_tvalid;
    busy_q[RST_CNP_OUT] <= cnp_tvalid;
    busy_q[RST_CREDIT] <= cr_tvalid;
    busy_q[RST_REGISTER] <= s_axil_awvalid || s_axil_arvalid;
    busy_q[RST_QP_CLEAR] <= rst_n && !qc_init_done;
  end

  always @(negedge rst_n) begin
    for (int s = 0; s < 8; s++) begin
      if (busy_q[s] === 1'b1) u_reset.sample(s);
    end
  end

endmodule

bind kp_top kp_top_cov #(
    .NUM_PORTS(NUM_PORTS),
    .NQ(NQ),
    .BANKS(KP_BANKS),
    .CELL_IDX_W(KP_CELL_IDX_W),
    .BANK_LSB(KP_ROW_W),
    .CNT_W(KP_CNT_W),
    .VD_W(KP_VD_W),
    .DEC_W(KP_DEC_W),
    .IG_EV_W(KP_IG_EV_W),
    .AD_EV_W(KP_AD_EV_W),
    .AD_GEV_W(KP_AD_GEV_W),
    .VD_PORT_LSB(KP_VD_PORT_LSB),
    .VD_REASON_LSB(KP_VD_REASON_LSB),
    .DEC_PORT_LSB(KP_DEC_PORT_LSB),
    .DEC_ADMIT(KP_DEC_ADMIT),
    .DEC_APRIO_LSB(KP_DEC_APRIO_LSB),
    .DEC_CELLS_LSB(KP_DEC_CELLS_LSB),
    .DEC_ROCE(KP_DEC_ROCE)
) u_cov (
    .clk(clk),
    .rst_n(rst_n),
    .ic_vd_valid(ic_vd_valid),
    .ic_vd_data(ic_vd_data),
    .ad_dec_valid(ad_dec_valid),
    .ad_dec_data(ad_dec_data),
    .cs_lossless_mask(cs_lossless_mask),
    .ig_ev(ig_ev),
    .ad_ev(ad_ev),
    .ad_gev(ad_gev),
    .ad_drop_valid(ad_drop_valid),
    .ad_drop_qid(ad_drop_qid),
    .ad_drop_reason(ad_drop_reason),
    .ad_int_lossless(ad_int_lossless),
    .bf_wr_valid(bf_wr_valid),
    .bf_wr_write(bf_wr_write),
    .bf_wr_cell(bf_wr_cell),
    .bf_wr_nofree(bf_wr_nofree),
    .bf_bank_awake(bf_bank_awake),
    .bf_ev_ecc_corr(bf_ev_ecc_corr),
    .bf_ev_ecc_uncorr(bf_ev_ecc_uncorr),
    .fl_parity_err(u_link.fl_parity_err),
    .lr_parity_err(u_link.lr_parity_err),
    .qu_parity_err(u_link.qu_parity_err),
    .lk_int_parity(lk_int_parity),
    .lk_used_cells(lk_used_cells),
    .pf_ev_storm(pf_ev_storm),
    .commit(u_csr_pm.u_regs.commit),
    .ig_busy(ig_busy),
    .pfc_tvalid(pfc_tvalid),
    .host_tvalid(host_tvalid),
    .cnp_tvalid(cnp_tvalid),
    .cr_tvalid(cr_tvalid),
    .s_axil_awvalid(s_axil_awvalid),
    .s_axil_arvalid(s_axil_arvalid),
    .qc_init_done(qc_init_done),
    .qacceptn(qacceptn),
    .qdeny(qdeny),
    .irq(irq)
);
