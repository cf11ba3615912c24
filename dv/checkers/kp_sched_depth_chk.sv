module kp_sched_depth_chk #(
    parameter int NUM_PORTS = 1,
    parameter int CELLS_W = 9
) (
    input logic clk,
    input logic rst_n,
    input logic sc_first_fire,
    input logic [5:0] bf_rd_rl,
    input logic [NUM_PORTS*8*15-1:0] ad_pp_occ_all,
    input logic [NUM_PORTS-1:0] cs_telem_en,
    input logic sc_valid_s1,
    input logic sc_valid_s2,
    input logic [14:0] sc_occ_s2,
    input logic [CELLS_W-1:0] sc_cells_s2,
    input logic sc_tm_valid,
    input logic sc_tm_en,
    input logic [13:0] sc_tm_deq
);

  localparam int NQ = NUM_PORTS * 8;
  localparam int DEPTH_MAX = 16383;

  // one entry two cycles after each first cell read
  a_stage1 :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) 1'b1 |=> sc_valid_s1 == $past(sc_first_fire));

  a_stage2 :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) 1'b1 |=> sc_valid_s2 == $past(sc_valid_s1));

  // the occupancy is that of the read's accounting queue in the cycle after the read
  int fire_qid;
  logic fire_en;

  always_ff @(posedge clk) begin
    if (sc_first_fire) begin
      fire_qid <= (int'(bf_rd_rl[1:0]) * 8 + int'(bf_rd_rl[4:2])) % NQ;
      fire_en  <= cs_telem_en[int'(bf_rd_rl[1:0]) % NUM_PORTS];
    end
  end

  a_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      sc_valid_s1 |=> sc_occ_s2 == $past(ad_pp_occ_all[fire_qid*15+:15]));

  a_enable :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      sc_valid_s1 |=> sc_tm_en == $past(fire_en));

  // less the stored cells, floored at zero and saturated
  int want_deq;

  always_comb begin
    want_deq = int'(sc_occ_s2) - int'(sc_cells_s2);
    if (want_deq < 0) want_deq = 0;
    if (want_deq > DEPTH_MAX) want_deq = DEPTH_MAX;
  end

  a_depth :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      sc_tm_valid |-> int'(sc_tm_deq) == want_deq);

endmodule

bind kp_sched_depth kp_sched_depth_chk #(
    .NUM_PORTS(NUM_PORTS),
    .CELLS_W  (CELLS_W)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .sc_first_fire(sc_first_fire),
    .bf_rd_rl     (bf_rd_rl),
    .ad_pp_occ_all(ad_pp_occ_all),
    .cs_telem_en  (cs_telem_en),
    .sc_valid_s1  (sc_valid_s1),
    .sc_valid_s2  (sc_valid_s2),
    .sc_occ_s2    (sc_occ_s2),
    .sc_cells_s2  (sc_cells_s2),
    .sc_tm_valid  (sc_tm_valid),
    .sc_tm_en     (sc_tm_en),
    .sc_tm_deq    (sc_tm_deq)
);
