module kp_admit_chk #(
    parameter int NUM_PORTS = 1,
    parameter int NQ = 8,
    parameter int CNT_W = 15,
    parameter int CELLS_W = 8,
    parameter int COUNT_W = 9,
    parameter int QID_W = 5,
    parameter int ALPHA_W = 4
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       ad_charge_s2,
    input logic                       ad_charge_carve,
    input logic [      QID_W-3-1:0]   ad_port_s2,
    input logic [          CNT_W-1:0] ad_carve_size_s2,
    input logic [          CNT_W-1:0] ad_carve_port_used_s2,
    input logic [          CNT_W-1:0] ad_occ_all_s2,
    input logic [       NQ*CNT_W-1:0] ad_occ_all,
    input logic [NUM_PORTS*CNT_W-1:0] ad_carve_port_used,
    input logic                       lk_rel0_carve,
    input logic                       lk_rel1_carve,
    input logic [          QID_W-1:0] ad_qid_s2,
    input logic [        CELLS_W-1:0] ad_cells_s2,
    input logic                       lk_rel0_valid,
    input logic [          QID_W-1:0] lk_rel0_qid,
    input logic                       lk_rel1_valid,
    input logic [          QID_W-1:0] lk_rel1_qid,
    input logic [        CELLS_W-1:0] lk_rel1_cells,
    input logic [        COUNT_W-1:0] ad_count_sel_s2,
    input logic [          CNT_W-1:0] ad_floor_used_rel_sel,
    input logic [          CNT_W-1:0] ad_shared_used_rel_sel,
    input logic [          CNT_W-1:0] ad_hdrm_used_rel_sel,
    input logic [       NQ*CNT_W-1:0] ad_floor_used_rel,
    input logic [       NQ*CNT_W-1:0] ad_shared_used_rel,
    input logic [       NQ*CNT_W-1:0] ad_hdrm_used_rel,
    input logic [       NQ*CNT_W-1:0] ad_floor_used,
    input logic [       NQ*CNT_W-1:0] ad_shared_used,
    input logic [       NQ*CNT_W-1:0] ad_hdrm_used,
    input logic [       NQ*CNT_W-1:0] ad_occ,
    input logic [NUM_PORTS*CNT_W-1:0] ad_hdrm_port_used,
    input logic [          CNT_W-1:0] ad_shared_total,
    input logic [          CNT_W-1:0] ad_charged_total,
    input logic                       qc_he_valid_s2,
    input logic [          CNT_W-1:0] ad_floor_used_s2,
    input logic [          CNT_W-1:0] ad_shared_used_s2,
    input logic [          CNT_W-1:0] ad_hdrm_used_s2,
    input logic [          CNT_W-1:0] ad_occ_s2,
    input logic [          CNT_W-1:0] ad_hdrm_port_used_s2,
    input logic                       qc_he_valid_s1,
    input logic [     $clog2(NQ)-1:0] ad_sel_s1,
    input logic                       ad_pick_keep_s1,
    input logic                       ad_pick_zero_s1,
    input logic                       ad_pick_left_s1,
    input logic [          CNT_W-1:0] ad_shared_used_sel_s1,
    input logic [          CNT_W-1:0] ad_shared_left_s1,
    input logic [     NQ*ALPHA_W-1:0] cs_alpha,
    input logic [          CNT_W+9:0] ad_key_pre_s1,
    input logic [     $clog2(NQ)-1:0] ad_sel_s2,
    input logic [          CNT_W-1:0] ad_floor_s2,
    input logic [       NQ*CNT_W-1:0] cs_floor
);

  localparam int PRIOS = 8;
  localparam int CNT_MAX = (1 << CNT_W) - 1;

  // cells released from each queue in this cycle, from the ports a cycle ago
  logic rel0_valid_q;
  logic [QID_W-1:0] rel0_qid_q;
  logic rel1_valid_q;
  logic [QID_W-1:0] rel1_qid_q;
  logic [CELLS_W-1:0] rel1_cells_q;
  logic rel0_carve_q;
  logic rel1_carve_q;
  int released_q[NQ];
  int carve_released_q[NQ];
  int carve_port_released_q[NUM_PORTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rel0_valid_q <= 1'b0;
      rel1_valid_q <= 1'b0;
    end else begin
      rel0_valid_q <= lk_rel0_valid;
      rel1_valid_q <= lk_rel1_valid;
    end
  end

  always_ff @(posedge clk) begin
    rel0_qid_q <= lk_rel0_qid;
    rel1_qid_q <= lk_rel1_qid;
    rel1_cells_q <= lk_rel1_cells;
    rel0_carve_q <= lk_rel0_carve;
    rel1_carve_q <= lk_rel1_carve;
  end

  // plain releases take the pools, carved ones the carve
  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) carve_port_released_q[p] = 0;
    for (int q = 0; q < NQ; q++) begin
      released_q[q] = ((rel0_valid_q && !rel0_carve_q && (int'(rel0_qid_q) == q)) ? 1 : 0) +
          ((rel1_valid_q && !rel1_carve_q && (int'(rel1_qid_q) == q)) ? int'(rel1_cells_q) : 0);
      carve_released_q[q] = ((rel0_valid_q && rel0_carve_q && (int'(rel0_qid_q) == q)) ? 1 : 0) +
          ((rel1_valid_q && rel1_carve_q && (int'(rel1_qid_q) == q)) ? int'(rel1_cells_q) : 0);
      carve_port_released_q[q/PRIOS] += carve_released_q[q];
    end
  end

  // cells enqueued minus cells released per queue, all and carved
  int shadow[NQ];
  int carve_shadow[NQ];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < NQ; q++) begin
        shadow[q] <= 0;
        carve_shadow[q] <= 0;
      end
    end else begin
      for (int q = 0; q < NQ; q++) begin
        shadow[q] <= shadow[q] + ((ad_charge_s2 && (int'(ad_qid_s2) == q)) ? int'(ad_cells_s2) : 0) -
            released_q[q] - carve_released_q[q];
        carve_shadow[q] <= carve_shadow[q] +
            ((ad_charge_carve && (int'(ad_qid_s2) == q)) ? int'(ad_cells_s2) : 0) - carve_released_q[q];
      end
    end
  end

  // The design keeps no carve count by queue. It is the whole occupancy less
  // the pool occupancy, taken here as a signed difference so a wrap shows.
  int carve_used_q[NQ];

  always_comb begin
    for (int q = 0; q < NQ; q++)
      carve_used_q[q] = int'(ad_occ_all[q*CNT_W+:CNT_W]) - int'(ad_occ[q*CNT_W+:CNT_W]);
  end

  // a counted release is never empty
  a_counted_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) lk_rel1_valid |-> lk_rel1_cells != '0);

  // sums over queues
  int hdrm_sum[NUM_PORTS];
  int carve_sum[NUM_PORTS];
  int shared_sum;
  int occ_sum;

  always_comb begin
    shared_sum = 0;
    occ_sum = 0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      hdrm_sum[p] = 0;
      carve_sum[p] = 0;
    end
    for (int q = 0; q < NQ; q++) begin
      shared_sum += int'(ad_shared_used[q*CNT_W+:CNT_W]);
      occ_sum += int'(ad_occ_all[q*CNT_W+:CNT_W]);
      hdrm_sum[q/PRIOS] += int'(ad_hdrm_used[q*CNT_W+:CNT_W]);
      carve_sum[q/PRIOS] += carve_used_q[q];
    end
  end

  a_shared_total :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) int'(ad_shared_total) == shared_sum);

  a_charged_total :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) int'(ad_charged_total) == occ_sum);

  // counters selected a cycle early, with the forwarded charge, match the queue's own
  int sel_q;
  int sel_p;

  always_comb begin
    sel_q = int'(ad_qid_s2) % NQ;
    sel_p = sel_q / PRIOS;
  end

  a_sel_counters :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) qc_he_valid_s2 |->
      (ad_floor_used_s2 == ad_floor_used[sel_q*CNT_W+:CNT_W]) &&
      (ad_shared_used_s2 == ad_shared_used[sel_q*CNT_W+:CNT_W]) &&
      (ad_hdrm_used_s2 == ad_hdrm_used[sel_q*CNT_W+:CNT_W]) &&
      (ad_occ_s2 == ad_occ[sel_q*CNT_W+:CNT_W]) &&
      (ad_occ_all_s2 == ad_occ_all[sel_q*CNT_W+:CNT_W]) &&
      (ad_hdrm_port_used_s2 == ad_hdrm_port_used[sel_p*CNT_W+:CNT_W]) &&
      (ad_carve_port_used_s2 == ad_carve_port_used[sel_p*CNT_W+:CNT_W]));

  // a carve admission fits the CARVE it was judged against, and stays within it
  int carve_port_s2;

  always_comb carve_port_s2 = int'(ad_port_s2) % NUM_PORTS;

  a_carve_fits :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) ad_charge_carve |->
      int'(ad_carve_port_used_s2) + int'(ad_cells_s2) <= int'(ad_carve_size_s2));

  a_carve_within :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) ad_charge_carve |=>
      int'(ad_carve_port_used[$past(carve_port_s2)*CNT_W+:CNT_W]) <= int'($past(ad_carve_size_s2)));

  // A carved decision leaves the floor, shared and headroom counters of its
  // queue as the releases alone make them, so the decision behind it sees
  // no pool charge from it.
  a_carve_no_pool :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) ad_charge_carve |=>
      (ad_floor_used[$past(sel_q)*CNT_W+:CNT_W] == $past(ad_floor_used_rel[sel_q*CNT_W+:CNT_W])) &&
      (ad_shared_used[$past(sel_q)*CNT_W+:CNT_W] == $past(ad_shared_used_rel[sel_q*CNT_W+:CNT_W])) &&
      (ad_hdrm_used[$past(sel_q)*CNT_W+:CNT_W] == $past(ad_hdrm_used_rel[sel_q*CNT_W+:CNT_W])));

  // the release of the selected queue, split apart, matches the queue's own
  a_sel_release :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) qc_he_valid_s2 |->
      (int'(ad_count_sel_s2) == released_q[sel_q]) &&
      (ad_floor_used_rel_sel == ad_floor_used_rel[sel_q*CNT_W+:CNT_W]) &&
      (ad_shared_used_rel_sel == ad_shared_used_rel[sel_q*CNT_W+:CNT_W]) &&
      (ad_hdrm_used_rel_sel == ad_hdrm_used_rel[sel_q*CNT_W+:CNT_W]));

  // the stage 1 key is formed from exactly one candidate, and that candidate
  // is the queue's released shared count
  logic [CNT_W-1:0] key_count_s1;

  always_comb begin
    if (ad_pick_keep_s1) key_count_s1 = ad_shared_used_sel_s1;
    else if (ad_pick_left_s1) key_count_s1 = ad_shared_left_s1;
    else key_count_s1 = '0;
  end

  a_key_pick_onehot :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) qc_he_valid_s1 |->
      $onehot({ad_pick_keep_s1, ad_pick_zero_s1, ad_pick_left_s1}));

  a_key_count :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) qc_he_valid_s1 |->
      key_count_s1 == ad_shared_used_rel[int'(ad_sel_s1)*CNT_W+:CNT_W]);

  // the stage 1 key against the threshold, written as (used + 1) << -alpha less
  // one for a negative alpha
  localparam int KEY_W = CNT_W + 9;

  function automatic logic [KEY_W:0] expected_key(input logic [CNT_W-1:0] used,
                                                  input logic signed [ALPHA_W-1:0] alpha);
    logic [KEY_W-1:0] wide;
    int shift;
    wide  = KEY_W'(used);
    shift = int'(alpha);
    if (shift < 0) return {1'b0, ((wide + 1'b1) << (-shift)) - 1'b1};
    return {used == CNT_W'(CNT_MAX), wide >> shift};
  endfunction

  a_key_pre :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) qc_he_valid_s1 |->
      ad_key_pre_s1 == expected_key(ad_shared_used_rel[int'(ad_sel_s1)*CNT_W+:CNT_W],
                                    cs_alpha[int'(ad_sel_s1)*ALPHA_W+:ALPHA_W]));

  // The floor kept with the stage 2 operation forms the split of the stage 1
  // operation, so it must be the floor that operation reads, also in the
  // first cycle of a new register set.
  a_floor_set :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) qc_he_valid_s2 |->
      ad_floor_s2 == cs_floor[int'(ad_sel_s2)*CNT_W+:CNT_W]);

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    a_port_headroom :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
        int'(ad_hdrm_port_used[p*CNT_W+:CNT_W]) == hdrm_sum[p]);

    a_port_carve :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
        int'(ad_carve_port_used[p*CNT_W+:CNT_W]) == carve_sum[p]);

    a_port_carve_release :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
        carve_port_released_q[p] <= int'(ad_carve_port_used[p*CNT_W+:CNT_W]));
  end

  for (genvar q = 0; q < NQ; q++) begin : g_queue
    wire [CNT_W-1:0] floor_used = ad_floor_used[q*CNT_W+:CNT_W];
    wire [CNT_W-1:0] shared_used = ad_shared_used[q*CNT_W+:CNT_W];
    wire [CNT_W-1:0] headroom_used = ad_hdrm_used[q*CNT_W+:CNT_W];
    wire [CNT_W-1:0] occ = ad_occ[q*CNT_W+:CNT_W];
    wire [CNT_W-1:0] occ_all = ad_occ_all[q*CNT_W+:CNT_W];
    wire [COUNT_W-1:0] released = COUNT_W'(released_q[q]);
    wire [CELLS_W-1:0] charged = (ad_charge_s2 && (int'(ad_qid_s2) == q)) ? ad_cells_s2 : '0;

    // occupancy is the sum of its pools and equals charges minus releases
    a_occ_pools :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
        int'(occ) == int'(floor_used) + int'(shared_used) + int'(headroom_used));

    a_occ_all_pools :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
        int'(occ_all) == int'(floor_used) + int'(shared_used) + int'(headroom_used) + carve_used_q[q]);

    a_occ_shadow :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) int'(occ_all) == shadow[q]);

    a_carve_release :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
        carve_released_q[q] <= carve_used_q[q]);

    a_carve_shadow :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) carve_used_q[q] == carve_shadow[q]);

    // counters never wrap
    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) int'(released) <= int'(occ));

    a_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) int'(occ_all) + int'(charged) <= CNT_MAX);
  end

endmodule

bind kp_admit kp_admit_chk #(
    .NUM_PORTS(NUM_PORTS),
    .NQ       (NQ),
    .CNT_W    (CNT_W),
    .CELLS_W  (CELLS_W),
    .COUNT_W  (COUNT_W),
    .QID_W    (KP_QID_W),
    .ALPHA_W  (KP_ALPHA_W)
) u_chk (
    .clk                   (clk),
    .rst_n                 (rst_n),
    .ad_charge_s2          (ad_charge_s2),
    .ad_charge_carve       (ad_charge_carve),
    .ad_port_s2            (ad_port_s2),
    .ad_carve_size_s2      (ad_carve_size_s2),
    .ad_carve_port_used_s2 (ad_carve_port_used_s2),
    .ad_occ_all_s2         (ad_occ_all_s2),
    .ad_occ_all            (ad_occ_all),
    .ad_carve_port_used    (ad_carve_port_used),
    .lk_rel0_carve         (lk_rel0_carve),
    .lk_rel1_carve         (lk_rel1_carve),
    .ad_qid_s2             (ad_qid_s2),
    .ad_cells_s2           (ad_cells_s2),
    .lk_rel0_valid         (lk_rel0_valid),
    .lk_rel0_qid           (lk_rel0_qid),
    .lk_rel1_valid         (lk_rel1_valid),
    .lk_rel1_qid           (lk_rel1_qid),
    .lk_rel1_cells         (lk_rel1_cells),
    .ad_count_sel_s2       (ad_count_sel_s2),
    .ad_floor_used_rel_sel (ad_floor_used_rel_sel),
    .ad_shared_used_rel_sel(ad_shared_used_rel_sel),
    .ad_hdrm_used_rel_sel  (ad_hdrm_used_rel_sel),
    .ad_floor_used_rel     (ad_floor_used_rel),
    .ad_shared_used_rel    (ad_shared_used_rel),
    .ad_hdrm_used_rel      (ad_hdrm_used_rel),
    .ad_floor_used         (ad_floor_used),
    .ad_shared_used        (ad_shared_used),
    .ad_hdrm_used          (ad_hdrm_used),
    .ad_occ                (ad_occ),
    .ad_hdrm_port_used     (ad_hdrm_port_used),
    .ad_shared_total       (ad_shared_total),
    .ad_charged_total      (ad_charged_total),
    .qc_he_valid_s2        (qc_he_valid_s2),
    .ad_floor_used_s2      (ad_floor_used_s2),
    .ad_shared_used_s2     (ad_shared_used_s2),
    .ad_hdrm_used_s2       (ad_hdrm_used_s2),
    .ad_occ_s2             (ad_occ_s2),
    .ad_hdrm_port_used_s2  (ad_hdrm_port_used_s2),
    .qc_he_valid_s1        (qc_he_valid_s1),
    .ad_sel_s1             (ad_sel_s1),
    .ad_pick_keep_s1       (ad_pick_keep_s1),
    .ad_pick_zero_s1       (ad_pick_zero_s1),
    .ad_pick_left_s1       (ad_pick_left_s1),
    .ad_shared_used_sel_s1 (ad_shared_used_sel_s1),
    .ad_shared_left_s1     (ad_shared_left_s1),
    .cs_alpha              (cs_alpha),
    .ad_key_pre_s1         (ad_key_pre_s1),
    .ad_sel_s2             (ad_sel_s2),
    .ad_floor_s2           (ad_floor_s2),
    .cs_floor              (cs_floor)
);
