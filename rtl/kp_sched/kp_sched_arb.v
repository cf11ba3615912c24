module kp_sched_arb (
  clk,
  rst_n,
  lk_q_nonempty,
  lk_deq_ready,
  lk_deq_done,
  lk_deq_qid,
  lk_deq_len,
  cs_strict_mask,
  cs_drr_quantum,
  sc_deq_valid,
  sc_deq_qid,
  sc_deq_pick,
  sc_arb_busy
);

  parameter NUM_PORTS = 1;

  // verilator lint_off UNUSEDPARAM
`include "kp_params.vh"
  // verilator lint_on UNUSEDPARAM

  localparam NQ = NUM_PORTS * KP_PRIOS;
  localparam NQ_MAX = KP_MAX_PORTS * KP_PRIOS;
  localparam QUANTUM_W = 16;
  localparam DEFICIT_W = 20;
  localparam PEND_W = 3;
  localparam [DEFICIT_W-1:0] DEFICIT_BIG = KP_MAX_FRAME;
  localparam integer PORT_LAST = NUM_PORTS - 1;
  localparam [KP_PORT_W-1:0] PORT_MASK = PORT_LAST[KP_PORT_W-1:0];

  input wire clk;
  input wire rst_n;
  input wire [NQ-1:0] lk_q_nonempty;
  input wire lk_deq_ready;
  input wire lk_deq_done;
  // deficits are kept per priority, so the port bits of a charge are not needed
  // verilator lint_off UNUSEDSIGNAL
  input wire [KP_QID_W-1:0] lk_deq_qid;
  // verilator lint_on UNUSEDSIGNAL
  input wire [KP_LEN_W-1:0] lk_deq_len;
  input wire [KP_PRIOS-1:0] cs_strict_mask;
  input wire [KP_PRIOS*QUANTUM_W-1:0] cs_drr_quantum;
  output wire sc_deq_valid;
  output wire [KP_QID_W-1:0] sc_deq_qid;
  output reg [NQ-1:0] sc_deq_pick;
  output wire sc_arb_busy;

  integer q;
  integer s;
  integer e;
  integer c;
  integer n;
  integer d;

  // bits below an index
  function [KP_PRIOS-1:0] low_mask;
    input [KP_PRIO_W:0] index;
    integer k;
    begin
      low_mask = {KP_PRIOS{1'b0}};
      for (k = 0; k < KP_PRIOS; k = k + 1) begin
        low_mask[k] = k < index;
      end
    end
  endfunction

  // lowest set bit, each from its own compare
  function [KP_PRIOS-1:0] first_set;
    input [KP_PRIOS-1:0] bits;
    integer k;
    integer m;
    begin
      first_set = bits;
      for (k = 0; k < KP_PRIOS; k = k + 1) begin
        for (m = 0; m < k; m = m + 1) begin
          if (bits[m]) begin
            first_set[k] = 1'b0;
          end
        end
      end
    end
  endfunction

  // lowest set bit at or above the start, else the lowest set bit
  function [KP_PRIOS-1:0] round_robin;
    input [KP_PRIOS-1:0] bits;
    input [KP_PRIOS-1:0] from_start;
    reg [KP_PRIOS-1:0] upper;
    begin
      upper = bits & from_start;
      round_robin = (upper == {KP_PRIOS{1'b0}}) ? first_set(bits) : first_set(upper);
    end
  endfunction

  function [KP_PRIO_W-1:0] one_hot_index;
    input [KP_PRIOS-1:0] bits;
    integer k;
    begin
      one_hot_index = {KP_PRIO_W{1'b0}};
      for (k = 0; k < KP_PRIOS; k = k + 1) begin
        if (bits[k]) begin
          one_hot_index = one_hot_index | k[KP_PRIO_W-1:0];
        end
      end
    end
  endfunction

  // arbiter state
  reg sc_last_valid_q;
  reg [KP_QID_W-1:0] sc_last_qid_q;
  reg [KP_PRIO_W-1:0] sc_drr_cur_q;
  reg [KP_PRIOS*KP_PORT_W-1:0] sc_port_ptr_q;
  reg [KP_PRIOS*DEFICIT_W-1:0] sc_deficit_q;
  reg [KP_PRIOS-1:0] sc_def_pos_q;
  reg [KP_PRIOS-1:0] sc_def_big_q;
  reg [KP_PRIOS-1:0] sc_def_rep_pos_q;
  reg [KP_PRIOS-1:0] sc_def_rep_big_q;
  reg [KP_PRIOS*PEND_W-1:0] sc_pend_q;

  // queue eligibility
  // a queue dequeued last cycle is skipped because its nonempty bit is one cycle stale
  reg [NQ_MAX-1:0] sc_q_elig;
  reg [KP_PRIOS-1:0] sc_class_ready;
  reg [KP_PRIOS-1:0] sc_class_busy;

  always @(*) begin
    sc_q_elig = {NQ_MAX{1'b0}};
    sc_q_elig[NQ-1:0] = lk_q_nonempty;
    if (sc_last_valid_q) begin
      sc_q_elig[sc_last_qid_q] = 1'b0;
    end
    sc_class_ready = {KP_PRIOS{1'b0}};
    sc_class_busy = {KP_PRIOS{1'b0}};
    for (q = 0; q < NQ; q = q + 1) begin
      sc_class_ready[q%KP_PRIOS] = sc_class_ready[q%KP_PRIOS] | sc_q_elig[q];
      sc_class_busy[q%KP_PRIOS] = sc_class_busy[q%KP_PRIOS] | lk_q_nonempty[q];
    end
  end

  // strict pick, highest first
  // a busy strict class whose only queue was just served stalls the lower classes for
  // that cycle rather than let them pass it on a stale nonempty bit
  wire [KP_PRIOS-1:0] sc_strict_cand = cs_strict_mask & sc_class_busy;
  reg [KP_PRIOS-1:0] sc_strict_top;

  always @(*) begin
    for (s = 0; s < KP_PRIOS; s = s + 1) begin
      sc_strict_top[s] = (sc_strict_cand >> s) == {{(KP_PRIOS - 1) {1'b0}}, 1'b1};
    end
  end

  wire sc_strict_busy = sc_strict_cand != {KP_PRIOS{1'b0}};
  wire sc_strict_found = (sc_strict_top & sc_class_ready) != {KP_PRIOS{1'b0}};

  // drr eligibility
  wire [KP_PRIOS-1:0] sc_drr_busy = sc_class_busy & ~cs_strict_mask;

  // new round when no busy class has credit left; the round's signs are precomputed so
  // a class can be served in the cycle it is replenished
  wire sc_replenish = (sc_drr_busy != {KP_PRIOS{1'b0}}) && ((sc_drr_busy & sc_def_pos_q) == {KP_PRIOS{1'b0}});
  wire [KP_PRIOS-1:0] sc_run_credit = sc_drr_busy & sc_def_pos_q;
  wire [KP_PRIOS-1:0] sc_rep_credit = sc_drr_busy & sc_def_rep_pos_q;

  // a class whose last dequeue is not charged yet is served again only if its deficit
  // covers a maximum frame or no other busy class has credit; in the second case the
  // slot would go unused otherwise, and the extra debt is carried into the next round
  // Both the running round and a new one are judged, so that the replenish decision
  // only chooses between two finished picks.
  reg [KP_PRIOS-1:0] sc_run_elig;
  reg [KP_PRIOS-1:0] sc_rep_elig;
  reg [KP_PRIOS-1:0] sc_pend_zero;
  reg [KP_PRIOS-1:0] sc_others_bit;
  reg [KP_PRIOS-1:0] sc_quantum_live;

  // a class whose quantum was just written 0 still holds its credit flags for one cycle,
  // so the quantum itself also gates the pick
  always @(*) begin
    for (e = 0; e < KP_PRIOS; e = e + 1) begin
      sc_quantum_live[e] = cs_drr_quantum[e*QUANTUM_W+:QUANTUM_W] != {QUANTUM_W{1'b0}};
      sc_pend_zero[e] = sc_pend_q[e*PEND_W+:PEND_W] == {PEND_W{1'b0}};
      sc_others_bit = ~({{(KP_PRIOS - 1) {1'b0}}, 1'b1} << e);
      sc_run_elig[e] = !cs_strict_mask[e] && sc_quantum_live[e] && sc_class_ready[e] && sc_def_pos_q[e] &&
        (sc_pend_zero[e] || sc_def_big_q[e] || ((sc_run_credit & sc_others_bit) == {KP_PRIOS{1'b0}}));
      sc_rep_elig[e] = !cs_strict_mask[e] && sc_quantum_live[e] && sc_class_ready[e] && sc_def_rep_pos_q[e] &&
        (sc_pend_zero[e] || sc_def_rep_big_q[e] || ((sc_rep_credit & sc_others_bit) == {KP_PRIOS{1'b0}}));
    end
  end

  // drr pick, round robin from the current class
  // The picks are formed side by side rather than as a walk from the current class:
  // the lowest eligible class at or above it, else the lowest eligible class.
  wire [KP_PRIOS-1:0] sc_drr_from_cur = ~low_mask({1'b0, sc_drr_cur_q});
  wire [KP_PRIOS-1:0] sc_run_pick = round_robin(sc_run_elig, sc_drr_from_cur);
  wire [KP_PRIOS-1:0] sc_rep_pick = round_robin(sc_rep_elig, sc_drr_from_cur);
  wire sc_run_found = sc_run_elig != {KP_PRIOS{1'b0}};
  wire sc_rep_found = sc_rep_elig != {KP_PRIOS{1'b0}};
  wire sc_drr_found = sc_replenish ? sc_rep_found : sc_run_found;
  wire [KP_PRIOS-1:0] sc_drr_pick = sc_replenish ? sc_rep_pick : sc_run_pick;
  wire [KP_PRIOS-1:0] sc_cur_class = sc_drr_from_cur & ~(sc_drr_from_cur << 1);

  // port pick per class, round robin after the last port served, ahead of the class pick
  reg [KP_PRIOS*KP_PORT_W-1:0] sc_class_port;
  reg [KP_PRIOS-1:0] sc_port_elig;
  reg [KP_PRIOS-1:0] sc_port_pick;
  reg [KP_PORT_W-1:0] sc_port_start;
  // a port number takes the low bits of the index
  // verilator lint_off UNUSEDSIGNAL
  reg [KP_PRIO_W-1:0] sc_port_index;
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin
    sc_class_port = {(KP_PRIOS * KP_PORT_W) {1'b0}};
    for (c = 0; c < KP_PRIOS; c = c + 1) begin
      sc_port_elig = {KP_PRIOS{1'b0}};
      for (n = 0; n < NUM_PORTS; n = n + 1) begin
        sc_port_elig[n] = sc_q_elig[n*KP_PRIOS+c];
      end
      sc_port_start = (sc_port_ptr_q[c*KP_PORT_W+:KP_PORT_W] + 1'b1) & PORT_MASK;
      sc_port_pick = round_robin(sc_port_elig, ~low_mask({{(KP_PRIO_W + 1 - KP_PORT_W) {1'b0}}, sc_port_start}));
      sc_port_index = one_hot_index(sc_port_pick);
      sc_class_port[c*KP_PORT_W+:KP_PORT_W] = sc_port_index[KP_PORT_W-1:0];
    end
  end

  // class and port, taken from a one-hot class so that no encoded number selects
  wire sc_sel_found = sc_strict_busy ? sc_strict_found : sc_drr_found;
  wire [KP_PRIOS-1:0] sc_sel_class = sc_strict_busy ? sc_strict_top : sc_drr_found ? sc_drr_pick : sc_cur_class;
  wire [KP_PRIO_W-1:0] sc_sel_prio = one_hot_index(sc_sel_class);
  reg [KP_PORT_W-1:0] sc_sel_port;

  always @(*) begin
    sc_sel_port = {KP_PORT_W{1'b0}};
    for (c = 0; c < KP_PRIOS; c = c + 1) begin
      if (sc_sel_class[c]) begin
        sc_sel_port = sc_sel_port | sc_class_port[c*KP_PORT_W+:KP_PORT_W];
      end
    end
  end

  wire sc_take = lk_deq_ready && sc_sel_found;
  wire [KP_QID_W-1:0] sc_take_qid = {sc_sel_port, sc_sel_prio};

  // The pick also leaves as one bit per queue, formed from the one-hot class
  // and that class's port, so that each queue head in the link unit has its
  // own select and no net fans out to all of them.
  // verilator lint_off UNUSEDSIGNAL
  integer pick_port;
  // verilator lint_on UNUSEDSIGNAL

  always @(*) begin
    for (q = 0; q < NQ; q = q + 1) begin
      pick_port = q / KP_PRIOS;
      sc_deq_pick[q] = sc_take && sc_sel_class[q%KP_PRIOS] &&
        (sc_class_port[(q%KP_PRIOS)*KP_PORT_W+:KP_PORT_W] == pick_port[KP_PORT_W-1:0]);
    end
  end
  wire [KP_PRIO_W-1:0] sc_done_prio = lk_deq_qid[KP_PRIO_W-1:0];

  // deficit and pending update
  // Every outcome of the cycle is summed from registers alone, and the strict
  // mask and the replenish decision only pick a sum and its sign flags. The
  // mask fans out across the unit and the replenish decision waits for every
  // class, so both are kept off the adders.
  reg [KP_PRIOS*DEFICIT_W-1:0] sc_deficit_next;
  reg [KP_PRIOS-1:0] sc_def_pos_next;
  reg [KP_PRIOS-1:0] sc_def_big_next;
  reg [KP_PRIOS-1:0] sc_def_rep_pos_next;
  reg [KP_PRIOS-1:0] sc_def_rep_big_next;
  reg [KP_PRIOS*PEND_W-1:0] sc_pend_next;
  reg [DEFICIT_W-1:0] sc_def_quantum;
  reg [DEFICIT_W-1:0] sc_def_charge;
  reg [DEFICIT_W-1:0] sc_def_run;
  reg [DEFICIT_W-1:0] sc_def_fill;
  reg [DEFICIT_W-1:0] sc_def_drop;
  reg [DEFICIT_W-1:0] sc_def_fill_rep;
  reg [DEFICIT_W-1:0] sc_def_drop_rep;
  reg sc_def_strict;
  reg sc_def_refill;
  reg sc_def_clear;
  reg [PEND_W-1:0] sc_pend_work;

  function deficit_pos;
    input [DEFICIT_W-1:0] value;
    begin
      deficit_pos = !value[DEFICIT_W-1] && (value != {DEFICIT_W{1'b0}});
    end
  endfunction

  function deficit_big;
    input [DEFICIT_W-1:0] value;
    begin
      deficit_big = !value[DEFICIT_W-1] && (value > DEFICIT_BIG);
    end
  endfunction

  always @(*) begin
    for (d = 0; d < KP_PRIOS; d = d + 1) begin
      sc_def_quantum = {{(DEFICIT_W - QUANTUM_W) {1'b0}}, cs_drr_quantum[d*QUANTUM_W+:QUANTUM_W]};
      sc_def_charge = {DEFICIT_W{1'b0}};
      if (lk_deq_done && (sc_done_prio == d[KP_PRIO_W-1:0])) begin
        sc_def_charge = {{(DEFICIT_W - KP_LEN_W) {1'b0}}, lk_deq_len};
      end

      // sums of each outcome
      sc_def_run = sc_deficit_q[d*DEFICIT_W+:DEFICIT_W] - sc_def_charge;
      sc_def_fill = sc_deficit_q[d*DEFICIT_W+:DEFICIT_W] + sc_def_quantum - sc_def_charge;
      sc_def_drop = {DEFICIT_W{1'b0}} - sc_def_charge;
      sc_def_fill_rep = sc_deficit_q[d*DEFICIT_W+:DEFICIT_W] + {sc_def_quantum[DEFICIT_W-2:0], 1'b0}
                      - sc_def_charge;
      sc_def_drop_rep = sc_def_quantum - sc_def_charge;

      // outcome pick
      sc_def_strict = cs_strict_mask[d];
      sc_def_refill = sc_replenish && sc_drr_busy[d];
      // Credit left from before the quantum was written 0 is dropped, because an emptied
      // class keeps its credit until the next round and would spend it when it fills again.
      sc_def_clear = sc_def_pos_q[d] && ((sc_replenish && !sc_drr_busy[d]) || !sc_quantum_live[d]);

      if (sc_def_strict) begin
        sc_deficit_next[d*DEFICIT_W+:DEFICIT_W] = {DEFICIT_W{1'b0}};
        sc_def_pos_next[d] = 1'b0;
        sc_def_big_next[d] = 1'b0;
        sc_def_rep_pos_next[d] = deficit_pos(sc_def_quantum);
        sc_def_rep_big_next[d] = deficit_big(sc_def_quantum);
      end else if (sc_def_refill) begin
        sc_deficit_next[d*DEFICIT_W+:DEFICIT_W] = sc_def_fill;
        sc_def_pos_next[d] = deficit_pos(sc_def_fill);
        sc_def_big_next[d] = deficit_big(sc_def_fill);
        sc_def_rep_pos_next[d] = deficit_pos(sc_def_fill_rep);
        sc_def_rep_big_next[d] = deficit_big(sc_def_fill_rep);
      end else if (sc_def_clear) begin
        sc_deficit_next[d*DEFICIT_W+:DEFICIT_W] = sc_def_drop;
        sc_def_pos_next[d] = deficit_pos(sc_def_drop);
        sc_def_big_next[d] = deficit_big(sc_def_drop);
        sc_def_rep_pos_next[d] = deficit_pos(sc_def_drop_rep);
        sc_def_rep_big_next[d] = deficit_big(sc_def_drop_rep);
      end else begin
        sc_deficit_next[d*DEFICIT_W+:DEFICIT_W] = sc_def_run;
        sc_def_pos_next[d] = deficit_pos(sc_def_run);
        sc_def_big_next[d] = deficit_big(sc_def_run);
        sc_def_rep_pos_next[d] = deficit_pos(sc_def_fill);
        sc_def_rep_big_next[d] = deficit_big(sc_def_fill);
      end

      sc_pend_work = sc_pend_q[d*PEND_W+:PEND_W];
      if (sc_take && (sc_sel_prio == d[KP_PRIO_W-1:0])) begin
        sc_pend_work = sc_pend_work + 1'b1;
      end
      if (lk_deq_done && (sc_done_prio == d[KP_PRIO_W-1:0])) begin
        sc_pend_work = sc_pend_work - 1'b1;
      end
      sc_pend_next[d*PEND_W+:PEND_W] = sc_pend_work;
    end
  end

  // state registers
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_last_valid_q <= 1'b0;
      sc_last_qid_q <= {KP_QID_W{1'b0}};
      sc_drr_cur_q <= {KP_PRIO_W{1'b0}};
      sc_port_ptr_q <= {(KP_PRIOS * KP_PORT_W) {1'b0}};
      sc_deficit_q <= {(KP_PRIOS * DEFICIT_W) {1'b0}};
      sc_def_pos_q <= {KP_PRIOS{1'b0}};
      sc_def_big_q <= {KP_PRIOS{1'b0}};
      sc_def_rep_pos_q <= {KP_PRIOS{1'b0}};
      sc_def_rep_big_q <= {KP_PRIOS{1'b0}};
      sc_pend_q <= {(KP_PRIOS * PEND_W) {1'b0}};
    end else begin
      sc_last_valid_q <= sc_take;
      sc_last_qid_q <= sc_take_qid;
      if (sc_take) begin
        sc_port_ptr_q[sc_sel_prio*KP_PORT_W+:KP_PORT_W] <= sc_sel_port;
        if (!sc_strict_busy) begin
          sc_drr_cur_q <= sc_sel_prio;
        end
      end
      sc_deficit_q <= sc_deficit_next;
      sc_def_pos_q <= sc_def_pos_next;
      sc_def_big_q <= sc_def_big_next;
      sc_def_rep_pos_q <= sc_def_rep_pos_next;
      sc_def_rep_big_q <= sc_def_rep_big_next;
      sc_pend_q <= sc_pend_next;
    end
  end

  assign sc_deq_valid = sc_take;
  assign sc_deq_qid = sc_take_qid;
  assign sc_arb_busy = (sc_pend_q != {(KP_PRIOS * PEND_W) {1'b0}});

endmodule
