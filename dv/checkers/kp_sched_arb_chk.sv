module kp_sched_arb_chk #(
    parameter int PRIOS = 8,
    parameter int DEFICIT_W = 20,
    parameter int PEND_W = 3,
    parameter int QUANTUM_W = 16
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       sc_take,
    input logic [2:0]                 sc_sel_prio,
    input logic                       lk_deq_done,
    input logic [2:0]                 sc_done_prio,
    input logic [PRIOS*PEND_W-1:0]    sc_pend_q,
    input logic [PRIOS*DEFICIT_W-1:0] sc_deficit_q,
    input logic [PRIOS-1:0]           cs_strict_mask,
    input logic [PRIOS*QUANTUM_W-1:0] cs_drr_quantum
);

  // every charge belongs to a dequeue in flight
  for (genvar p = 0; p < PRIOS; p++) begin : g_prio
    wire [PEND_W-1:0] pend = sc_pend_q[p*PEND_W+:PEND_W];
    wire signed [DEFICIT_W-1:0] deficit = sc_deficit_q[p*DEFICIT_W+:DEFICIT_W];

    a_pend_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
        lk_deq_done && (sc_done_prio == p) && !(sc_take && (sc_sel_prio == p)) |-> pend != 0);

    a_pend_no_overflow :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
        sc_take && (sc_sel_prio == p) && !(lk_deq_done && (sc_done_prio == p)) |->
        pend != {PEND_W{1'b1}});

    // quantum at most 65535, overdraw at most one packet per dequeue in flight
    a_deficit_range :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
        (deficit <= 65535) && (deficit >= -((1 << PEND_W) * 16383)));

    // a quantum of 0 never serves its priority and leaves it no credit
    wire quantum_zero = cs_drr_quantum[p*QUANTUM_W+:QUANTUM_W] == 0;

    a_zero_quantum_no_pick :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
        sc_take && (sc_sel_prio == p) && !cs_strict_mask[p] |-> !quantum_zero);

    a_zero_quantum_no_credit :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
        quantum_zero |=> deficit <= 0);
  end

endmodule

bind kp_sched_arb kp_sched_arb_chk #(
    .PRIOS    (KP_PRIOS),
    .DEFICIT_W(DEFICIT_W),
    .PEND_W   (PEND_W),
    .QUANTUM_W(QUANTUM_W)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .sc_take       (sc_take),
    .sc_sel_prio   (sc_sel_prio),
    .lk_deq_done   (lk_deq_done),
    .sc_done_prio  (sc_done_prio),
    .sc_pend_q     (sc_pend_q),
    .sc_deficit_q  (sc_deficit_q),
    .cs_strict_mask(cs_strict_mask),
    .cs_drr_quantum(cs_drr_quantum)
);
