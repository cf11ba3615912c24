module kp_buf_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       ig_cell_valid,
    input logic [7:0] lk_bank_live,
    input logic [7:0] lk_bank_free_nz,
    input logic       bf_rd_fire,
    input logic       bf_out_valid,
    input logic [7:0] bf_bank_write,
    input logic [7:0] bf_bank_read,
    input logic [7:0] bf_ac_write,
    input logic [7:0] bf_ac_read,
    input logic [7:0] bf_bank_sleep,
    input logic [7:0] bf_bank_awake,
    input logic [7:0] bf_wr_awake,
    input logic       bf_busy,
    input logic       bf_ev_ecc_corr,
    input logic       bf_ev_ecc_uncorr,
    input logic       bf_out_ecc_err,
    input logic       cs_sleep_en,
    input logic       bf_traffic
);

  localparam int READ_LATENCY = 4;
  localparam int WAKE_CYCLES = 4;

  // one access per bank and cycle, never asleep or waking
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) (bf_bank_write & bf_bank_read) == 8'd0);

  a_write_awake :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) (bf_bank_write & ~bf_bank_awake) == 8'd0);

  a_read_awake :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) (bf_bank_read & ~bf_bank_awake) == 8'd0);

  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) $onehot0(bf_bank_write));

  // bank access stage: every choice reaches its bank in the next cycle, and
  // a bank is awake in its access cycle
  a_access_next :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      bf_ac_write == $past(bf_bank_write) && bf_ac_read == $past(bf_bank_read));

  a_access_awake :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      ((bf_ac_write | bf_ac_read) & ~bf_bank_awake) == 8'd0);

  a_access_busy :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) (bf_ac_write != 8'd0) |-> bf_busy);

  // sleep rules
  a_bank0_awake :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) !bf_bank_sleep[0]);

  a_live_not_asleep :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) (lk_bank_live & bf_bank_sleep) == 8'd0);

  a_live_awake :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) (lk_bank_live & ~bf_bank_awake) == 8'd0);

  a_sleep_enabled :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) !cs_sleep_en |=> bf_bank_sleep == 8'd0);

  // a bank is awake once it has been out of sleep for WAKE_CYCLES cycles
  logic [7:0] slept[WAKE_CYCLES];
  logic [7:0] slept_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int c = 0; c < WAKE_CYCLES; c++) slept[c] <= 8'd0;
    end else begin
      slept[0] <= bf_bank_sleep;
      for (int c = 1; c < WAKE_CYCLES; c++) slept[c] <= slept[c-1];
    end
  end

  always_comb begin
    slept_any = bf_bank_sleep;
    for (int c = 0; c < WAKE_CYCLES; c++) slept_any = slept_any | slept[c];
  end

  a_wake_time :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) bf_bank_awake == ~slept_any);

  // the write bank choice reads the awake flags from a register formed a cycle ahead
  a_write_awake_view :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) bf_wr_awake == bf_bank_awake);

  a_asleep_not_awake :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) (bf_bank_sleep & bf_bank_awake) == 8'd0);

  // the spare pool never shrinks below two while cells arrive
  a_spare_kept :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) bf_traffic && ($countones(
      ~bf_bank_sleep & lk_bank_free_nz
  ) >= 2) |=> ($countones(
      ~bf_bank_sleep & $past(lk_bank_free_nz)
  ) >= 2));

  a_spare_woken :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) cs_sleep_en && bf_traffic && ($countones(
      ~bf_bank_sleep & lk_bank_free_nz
  ) < 2) && ((bf_bank_sleep & lk_bank_free_nz) != 8'd0) |=> $countones(
      bf_bank_sleep
  ) < $past(
      $countones(bf_bank_sleep)
  ));

  // read data returns a fixed time after the bank read
  a_out_after_read :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) bf_rd_fire |-> ##READ_LATENCY bf_out_valid);

  a_out_from_read :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) bf_out_valid |-> $past(
      bf_rd_fire, READ_LATENCY
  ));

  a_events_valid :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      (bf_ev_ecc_corr || bf_ev_ecc_uncorr) |-> bf_out_valid);

  a_err_event :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) bf_out_ecc_err == bf_ev_ecc_uncorr);

  a_busy_read :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) bf_rd_fire || bf_out_valid |-> bf_busy);

  a_busy_cell :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) ig_cell_valid |=> bf_busy);

endmodule

bind kp_buf kp_buf_chk u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .ig_cell_valid   (ig_cell_valid),
    .lk_bank_live    (lk_bank_live),
    .lk_bank_free_nz (lk_bank_free_nz),
    .bf_rd_fire      (bf_rd_fire),
    .bf_out_valid    (bf_out_valid),
    .bf_bank_write   (bf_bank_write),
    .bf_bank_read    (bf_bank_read),
    .bf_ac_write     (bf_ac_write),
    .bf_ac_read      (bf_ac_read),
    .bf_bank_sleep   (bf_bank_sleep),
    .bf_bank_awake   (bf_bank_awake),
    .bf_wr_awake     (bf_wr_awake),
    .bf_busy         (bf_busy),
    .bf_ev_ecc_corr  (bf_ev_ecc_corr),
    .bf_ev_ecc_uncorr(bf_ev_ecc_uncorr),
    .bf_out_ecc_err  (bf_out_ecc_err),
    .cs_sleep_en     (cs_sleep_en),
    .bf_traffic      (bf_traffic)
);
