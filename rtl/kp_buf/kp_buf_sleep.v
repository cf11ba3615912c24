module kp_buf_sleep (
    clk,
    rst_n,
    cs_sleep_en,
    cs_sleep_idle,
    cs_tick,
    lk_bank_live,
    lk_bank_free_nz,
    bf_traffic,
    bf_bank_use,
    bf_bank_sleep,
    bf_wr_awake
);

  parameter WAKE_CYCLES = 4;

  `include "kp_params.vh"

  localparam QUIET_W = 2;
  localparam [QUIET_W-1:0] QUIET_DONE = 2'd3;

  input wire clk;
  input wire rst_n;

  input wire cs_sleep_en;
  input wire [KP_TIME_W-1:0] cs_sleep_idle;
  input wire cs_tick;
  input wire [KP_BANKS-1:0] lk_bank_live;
  input wire [KP_BANKS-1:0] lk_bank_free_nz;
  input wire bf_traffic;
  input wire [KP_BANKS-1:0] bf_bank_use;

  output wire [KP_BANKS-1:0] bf_bank_sleep;
  output wire [KP_BANKS-1:0] bf_wr_awake;

  reg [KP_BANKS-1:0] bf_sleep_q;

  // quiet time per bank
  // the live flags lag the last access, and the pointer memories of a bank
  // may finish a write after that, so a bank sleeps only after three quiet
  // cycles
  reg [KP_BANKS*QUIET_W-1:0] bf_quiet_q;
  wire [KP_BANKS-1:0] bf_quiet;

  genvar bank;
  generate
    for (bank = 0; bank < KP_BANKS; bank = bank + 1) begin : g_quiet
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bf_quiet_q[bank*QUIET_W+:QUIET_W] <= {QUIET_W{1'b0}};
        end else if (lk_bank_live[bank] || bf_bank_use[bank]) begin
          bf_quiet_q[bank*QUIET_W+:QUIET_W] <= {QUIET_W{1'b0}};
        end else if (bf_quiet_q[bank*QUIET_W+:QUIET_W] != QUIET_DONE) begin
          bf_quiet_q[bank*QUIET_W+:QUIET_W] <= bf_quiet_q[bank*QUIET_W+:QUIET_W] + 1'b1;
        end
      end

      assign bf_quiet[bank] = (bf_quiet_q[bank*QUIET_W+:QUIET_W] == QUIET_DONE) &&
          !lk_bank_live[bank] && !bf_bank_use[bank];
    end
  endgenerate

  // empty time in microseconds
  reg [KP_TIME_W-1:0] bf_idle_q;
  wire bf_active;
  wire bf_idle;

  assign bf_active = bf_traffic || (|lk_bank_live);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_idle_q <= {KP_TIME_W{1'b0}};
    end else if (bf_active || !cs_sleep_en) begin
      bf_idle_q <= {KP_TIME_W{1'b0}};
    end else if (cs_tick && (bf_idle_q != {KP_TIME_W{1'b1}})) begin
      bf_idle_q <= bf_idle_q + 1'b1;
    end
  end

  assign bf_idle = !bf_active && (bf_idle_q >= cs_sleep_idle);

  // spare pool
  // the pool holds the banks that are awake or waking and have free cells.
  // Traffic wakes a bank when fewer than two are in it, and the highest quiet
  // bank sleeps only when three or more are, so the two rules never undo
  // each other.
  wire [KP_BANKS-1:0] bf_pool;
  wire [KP_BANKS-1:0] bf_pool_rest;
  wire [KP_BANKS-1:0] bf_pool_rest2;
  wire bf_pool_two;
  wire bf_pool_three;

  assign bf_pool = ~bf_sleep_q & lk_bank_free_nz;
  assign bf_pool_rest = bf_pool & (bf_pool - 1'b1);
  assign bf_pool_rest2 = bf_pool_rest & (bf_pool_rest - 1'b1);
  assign bf_pool_two = |bf_pool_rest;
  assign bf_pool_three = |bf_pool_rest2;

  // wake the lowest sleeping bank with free cells
  wire [KP_BANKS-1:0] bf_wake_cand;
  wire [KP_BANKS-1:0] bf_wake_pick;
  wire bf_need_wake;

  assign bf_wake_cand = bf_sleep_q & lk_bank_free_nz;
  assign bf_wake_pick = bf_wake_cand & ~(bf_wake_cand - 1'b1);
  assign bf_need_wake = bf_traffic && !bf_pool_two;

  // sleep the highest quiet bank above bank 0
  wire [KP_BANKS-1:0] bf_doze_cand;
  reg [KP_BANKS-1:0] bf_doze_pick;
  integer index;

  assign bf_doze_cand = ~bf_sleep_q & bf_quiet & {{(KP_BANKS - 1) {1'b1}}, 1'b0};

  always @(*) begin
    bf_doze_pick = {KP_BANKS{1'b0}};
    for (index = 0; index < KP_BANKS; index = index + 1) begin
      if (bf_doze_cand[index]) begin
        bf_doze_pick = {KP_BANKS{1'b0}};
        bf_doze_pick[index] = 1'b1;
      end
    end
  end

  // next sleep state
  reg [KP_BANKS-1:0] bf_sleep_next;

  always @(*) begin
    bf_sleep_next = bf_sleep_q;
    if (bf_idle) begin
      bf_sleep_next = bf_sleep_next | bf_doze_cand;
    end else if (bf_pool_three) begin
      bf_sleep_next = bf_sleep_next | bf_doze_pick;
    end
    if (bf_need_wake) begin
      bf_sleep_next = bf_sleep_next & ~bf_wake_pick;
    end
    bf_sleep_next = bf_sleep_next & ~lk_bank_live & ~bf_bank_use;
    bf_sleep_next[0] = 1'b0;
    if (!cs_sleep_en) begin
      bf_sleep_next = {KP_BANKS{1'b0}};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bf_sleep_q <= {KP_BANKS{1'b0}};
    end else begin
      bf_sleep_q <= bf_sleep_next;
    end
  end

  assign bf_bank_sleep = bf_sleep_q;

  // awake flags for the write bank choice
  // The choice reads this register, not the sleep register, which loads every
  // register of the pointer memories. The register is formed from the next
  // sleep state and WAKE_CYCLES of sleep history, as the RAM wrapper counts, so
  // it equals the awake flags of the banks in every cycle.
  reg [KP_BANKS-1:0] bf_wr_awake_q;

  generate
    for (bank = 0; bank < KP_BANKS; bank = bank + 1) begin : g_awake
      reg [WAKE_CYCLES-2:0] bf_slept_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          bf_slept_q <= {(WAKE_CYCLES - 1) {1'b0}};
          bf_wr_awake_q[bank] <= 1'b1;
        end else begin
          bf_slept_q <= {bf_slept_q[WAKE_CYCLES-3:0], bf_sleep_q[bank]};
          bf_wr_awake_q[bank] <= !bf_sleep_next[bank] && !bf_sleep_q[bank] && !(|bf_slept_q);
        end
      end
    end
  endgenerate

  assign bf_wr_awake = bf_wr_awake_q;

endmodule
