module kp_csr_power (
    clk,
    rst_n,
    qreqn,
    qacceptn,
    qdeny,
    qactive,
    mac_rx_tvalid,
    cr_tvalid,
    s_axil_awvalid,
    s_axil_wvalid,
    s_axil_arvalid,
    ig_busy,
    pa_busy,
    ic_busy,
    ad_busy,
    bf_busy,
    lk_busy,
    sc_busy,
    pf_busy,
    pr_busy,
    csr_busy,
    lk_used_cells,
    qc_init_done,
    tick_div,
    cs_tick,
    cs_now_us,
    cs_rx_hold,
    cs_qstopped,
    cs_rx_clk_en
);

  parameter NUM_PORTS = 1;

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam TICK_W = 16;
  localparam [1:0] Q_RUN = 2'd0;
  localparam [1:0] Q_STOPPED = 2'd1;
  localparam [1:0] Q_DENIED = 2'd2;

  input wire clk;
  input wire rst_n;
  input wire qreqn;
  output wire qacceptn;
  output wire qdeny;
  output wire qactive;
  input wire [NUM_PORTS-1:0] mac_rx_tvalid;
  input wire cr_tvalid;
  input wire s_axil_awvalid;
  input wire s_axil_wvalid;
  input wire s_axil_arvalid;
  input wire [NUM_PORTS-1:0] ig_busy;
  input wire [NUM_PORTS-1:0] pa_busy;
  input wire [NUM_PORTS-1:0] ic_busy;
  input wire ad_busy;
  input wire bf_busy;
  input wire lk_busy;
  input wire sc_busy;
  input wire [NUM_PORTS-1:0] pf_busy;
  input wire [NUM_PORTS-1:0] pr_busy;
  input wire csr_busy;
  input wire [KP_CNT_W-1:0] lk_used_cells;
  input wire qc_init_done;
  input wire [TICK_W-1:0] tick_div;
  output wire cs_tick;
  output wire [KP_TIME_W-1:0] cs_now_us;
  output wire cs_rx_hold;
  output wire cs_qstopped;
  output wire [NUM_PORTS-1:0] cs_rx_clk_en;

  // microsecond prescaler, a divider of 0 or 1 ticks every cycle
  reg [TICK_W-1:0] tick_count_q;
  reg tick_q;
  reg [KP_TIME_W-1:0] now_us_q;

  wire [TICK_W:0] tick_count_inc = {1'b0, tick_count_q} + 1'b1;
  wire tick_wrap = tick_count_inc >= {1'b0, tick_div};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_count_q <= {TICK_W{1'b0}};
      tick_q <= 1'b0;
      now_us_q <= {KP_TIME_W{1'b0}};
    end else begin
      tick_q <= tick_wrap;
      if (tick_wrap) begin
        tick_count_q <= {TICK_W{1'b0}};
        now_us_q <= now_us_q + 1'b1;
      end else begin
        tick_count_q <= tick_count_inc[TICK_W-1:0];
      end
    end
  end

  // activity, without a clock
  wire unit_busy = (|ig_busy) || (|pa_busy) || (|ic_busy) || ad_busy || bf_busy || lk_busy ||
      sc_busy || (|pf_busy) || (|pr_busy);
  wire inputs_active = (|mac_rx_tvalid) || cr_tvalid || s_axil_awvalid || s_axil_wvalid ||
      s_axil_arvalid;

  assign qactive = inputs_active || unit_busy;

  // qreqn comes from the clock controller's domain
  // The synchronizer resets to a request and the channel to stopped, so that qacceptn
  // and qdeny are low in reset and a reset released with qreqn low leaves the block
  // stopped. With qreqn high the exit then runs as after any stop.
  wire qreqn_sync;

  kp_sync #(
      .STAGES(2),
      .RESET_VALUE(1'b0)
  ) u_qreqn_sync (
      .clk(clk),
      .rst_n(rst_n),
      .sync_in(qreqn),
      .sync_out(qreqn_sync)
  );

  // q-channel
  reg [1:0] q_state_q;

  wire quiet = !inputs_active && !unit_busy && !csr_busy && (lk_used_cells == {KP_CNT_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_state_q <= Q_STOPPED;
    end else begin
      case (q_state_q)
        Q_RUN: begin
          if (!qreqn_sync) begin
            q_state_q <= quiet ? Q_STOPPED : Q_DENIED;
          end
        end
        default: begin
          if (qreqn_sync) begin
            q_state_q <= Q_RUN;
          end
        end
      endcase
    end
  end

  wire stopped = q_state_q == Q_STOPPED;

  assign qacceptn = !stopped;
  assign qdeny = q_state_q == Q_DENIED;
  assign cs_tick = tick_q;
  assign cs_now_us = now_us_q;
  assign cs_qstopped = stopped;
  assign cs_rx_hold = !qc_init_done || stopped;
  assign cs_rx_clk_en = mac_rx_tvalid | ig_busy | pa_busy | ic_busy;

endmodule
