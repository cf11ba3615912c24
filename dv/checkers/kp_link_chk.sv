module kp_link_chk #(
    parameter int NUM_PORTS = 1,
    parameter int BANKS = 8,
    parameter int ROWS = 2048,
    parameter int RS_W = 123,
    parameter int RS_FIRST = 0,
    parameter int ENQD_LSB = 109,
    parameter int DEPTH_W = 14,
    parameter int DEC_W = 103,
    parameter int DEC_PORT_LSB = 0,
    parameter int DEC_ADMIT = 2,
    parameter int DEC_CARVE = 102,
    parameter int DEC_DEPTH = 32,
    parameter int PD_W = 110,
    parameter int PD_CELLS_LSB = 77,
    parameter int PD_CARVE = 109,
    parameter int RL_W = 6,
    parameter int RL_CARVE = 5
) (
    input logic clk,
    input logic rst_n,
    input logic bf_wr_valid,
    input logic bf_wr_write,
    input logic [$clog2(BANKS)+$clog2(ROWS)-1:0] bf_wr_cell,
    input logic bf_wr_nofree,
    input logic [BANKS-1:0] lk_fl_avail,
    input logic [BANKS*$clog2(ROWS)-1:0] lk_fl_head,
    input logic [BANKS-1:0] lk_bank_free_nz,
    input logic [BANKS-1:0] lk_bank_live,
    input logic [BANKS-1:0] bf_bank_sleep,
    input logic [BANKS-1:0] bf_bank_awake,
    input logic bf_rd_fire,
    input logic [$clog2(BANKS)+$clog2(ROWS)-1:0] bf_rd_cell,
    input logic rb_free_valid,
    input logic [$clog2(BANKS)+$clog2(ROWS)-1:0] rb_free_cell,
    input logic [14:0] lk_used_cells,
    input logic [14:0] lk_held_cells,
    input logic res_valid,
    input logic un_push_ready,
    input logic [NUM_PORTS-1:0] pt_res_ready,
    input logic rs_admit,
    input logic rs_vd_good,
    input logic rs_failed,
    input logic [7:0] rs_cells,
    input logic rb_job_valid,
    input logic rb_job_back,
    input logic [NUM_PORTS-1:0] pt_held_inc,
    input logic [NUM_PORTS*8-1:0] pt_held_dec,
    input logic [NUM_PORTS-1:0] pt_held_void,
    input logic sc_deq_valid,
    input logic [4:0] sc_deq_qid,
    input logic [NUM_PORTS*8-1:0] sc_deq_pick,
    input logic lk_deq_ready,
    input logic [NUM_PORTS*8-1:0] lk_q_nonempty,
    input logic lk_deq_done,
    input logic sc_rd_room,
    input logic lk_rd_valid,
    input logic [$clog2(BANKS)+$clog2(ROWS)-1:0] lk_rd_cell,
    input logic bf_rd_ready,
    input logic lk_rel0_valid,
    input logic [RS_W-1:0] lk_rd_side,
    input logic rs_commit,
    input logic [$clog2(BANKS)+$clog2(ROWS)-1:0] rs_head,
    input logic [1:0] rs_port,
    input logic [2:0] rs_aprio,
    input logic [7:0] rs_release,
    input logic [DEPTH_W-1:0] rs_enqd,
    input logic lk_rel1_valid,
    input logic [4:0] lk_rel1_qid,
    input logic [7:0] lk_rel1_cells,
    input logic lk_unch_valid,
    input logic [35:0] lk_unch_data,
    input logic qc_unch_ready,
    input logic ad_dec_valid,
    input logic [DEC_W-1:0] ad_dec_data,
    input logic [NUM_PORTS-1:0] res_pop,
    input logic [1:0] res_port,
    input logic rs_carve,
    input logic [7:0] rs_charge,
    input logic cm_valid_q,
    input logic [PD_W-1:0] cm_desc_q,
    input logic un_push_valid,
    input logic desc_write,
    input logic [$clog2(BANKS)+$clog2(ROWS)-1:0] desc_write_head,
    input logic [PD_W-1:0] desc_write_desc,
    input logic wk_pkt_pop,
    input logic [$clog2(BANKS)+$clog2(ROWS)-1:0] wk_pkt_head,
    input logic [PD_W-1:0] wk_pkt_desc,
    input logic [RL_W-1:0] lk_rd_rl,
    input logic lk_rel0_carve,
    input logic lk_rel1_carve
);

  localparam int ROW_W = $clog2(ROWS);
  localparam int CELL_W = $clog2(BANKS) + ROW_W;
  localparam int CELLS = BANKS * ROWS;

  // allocated cells, set by the write stage and cleared by a performed read or a rollback
  logic [CELLS-1:0] allocated;
  logic [14:0] allocated_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      allocated <= '0;
      allocated_count <= '0;
    end else begin
      if (bf_wr_valid && bf_wr_write) allocated[bf_wr_cell] <= 1'b1;
      if (bf_rd_fire) allocated[bf_rd_cell] <= 1'b0;
      if (rb_free_valid) allocated[rb_free_cell] <= 1'b0;
      allocated_count <= allocated_count + 15'(bf_wr_valid && bf_wr_write) - 15'(bf_rd_fire)
          - 15'(rb_free_valid);
    end
  end

  wire [CELL_W-ROW_W-1:0] wr_bank = bf_wr_cell[CELL_W-1:ROW_W];

  // write stage takes the head of an awake bank's free list
  a_write_from_head :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      bf_wr_valid && bf_wr_write |->
      lk_fl_avail[wr_bank] && bf_bank_awake[wr_bank] &&
      lk_fl_head[wr_bank*ROW_W+:ROW_W] == bf_wr_cell[ROW_W-1:0]);

  a_nofree_rule :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) bf_wr_nofree |-> lk_bank_free_nz == '0);

  // cell conservation: no cell handed out twice, freed twice or read when free
  a_alloc_fresh :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      bf_wr_valid && bf_wr_write |-> !allocated[bf_wr_cell]);

  a_fire_allocated :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) bf_rd_fire |-> allocated[bf_rd_cell]);

  a_roll_allocated :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) rb_free_valid |-> allocated[rb_free_cell]);

  a_frees_distinct :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      bf_rd_fire && rb_free_valid |-> bf_rd_cell != rb_free_cell);

  a_read_allocated :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) lk_rd_valid |-> allocated[lk_rd_cell]);

  a_used_count :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) lk_used_cells == allocated_count);

  a_held_in_used :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) lk_held_cells <= lk_used_cells);

  // every picked packet that wrote cells goes to the rollback unit, marked
  // for rollback unless it commits
  wire roll_expected = res_valid && !(rs_admit && rs_vd_good && !rs_failed) && rs_cells != 8'd0;

  a_job_add :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      rb_job_valid == (res_valid && rs_cells != 8'd0));

  a_job_back :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      rb_job_valid |-> rb_job_back == roll_expected);

  // held count, counted here from the strobes
  // A rolled-back admitted packet is held again until the rollback frees
  // its cells. A port's decision releases its held cells unless it voids them.
  logic [14:0] held_next;
  logic [14:0] held_model_q;

  always_comb begin
    held_next = held_model_q - 15'(rb_free_valid);
    if (roll_expected && rs_admit) held_next = held_next + 15'(rs_cells);
    for (int p = 0; p < NUM_PORTS; p++) begin
      held_next = held_next + 15'(pt_held_inc[p]);
      if (!pt_held_void[p]) held_next = held_next - 15'(pt_held_dec[p*8+:8]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held_model_q <= '0;
    else held_model_q <= held_next;
  end

  a_held_count :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) lk_held_cells == held_model_q);

  // a bank with live cells never sleeps
  a_live_awake :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) (bf_bank_sleep & lk_bank_live) == '0);

  // dequeue
  a_deq_rule :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      sc_deq_valid |-> lk_deq_ready && lk_q_nonempty[sc_deq_qid[$clog2(NUM_PORTS*8)-1:0]]);

  // the one-hot pick names the same queue as the queue number, and only with a dequeue
  a_deq_pick :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      sc_deq_pick == (sc_deq_valid ? (NUM_PORTS*8)'(1) << sc_deq_qid[$clog2(NUM_PORTS*8)-1:0] : '0));

  a_deq_done :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      sc_deq_valid && lk_deq_ready |-> ##[1:3] lk_deq_done);

  a_deq_ready_gap :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      sc_deq_valid && lk_deq_ready |=> !lk_deq_ready);

  // reads
  a_read_room :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) lk_rd_valid |-> sc_rd_room);

  a_read_hold :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      lk_rd_valid && !bf_rd_ready |=> !lk_rd_valid || $stable(lk_rd_cell));

  a_rel0_on_fire :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) lk_rel0_valid == bf_rd_fire);

  // Counted releases leave in the order their packets were resolved. The head
  // cell of a committed packet owes its surplus until that release has left,
  // and its first cell may not be read before, so that the dequeue depth
  // sampled at that read never counts the surplus.
  localparam int RING = 4;
  logic ring_commit[RING];
  logic [CELL_W-1:0] ring_head[RING];
  logic [4:0] ring_qid[RING];
  logic [7:0] ring_cells[RING];
  logic ring_carve[RING];
  logic [1:0] ring_wr;
  logic [1:0] ring_rd;
  logic [2:0] ring_count;
  logic [CELLS-1:0] surplus_owed;
  wire release_added = res_valid && rs_release != 8'd0;
  wire [4:0] release_qid = {rs_port, rs_aprio};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_wr <= '0;
      ring_rd <= '0;
      ring_count <= '0;
      surplus_owed <= '0;
    end else begin
      if (lk_rel1_valid && ring_commit[ring_rd]) surplus_owed[ring_head[ring_rd]] <= 1'b0;
      if (release_added && rs_commit) surplus_owed[rs_head] <= 1'b1;
      ring_wr <= ring_wr + 2'(release_added);
      ring_rd <= ring_rd + 2'(lk_rel1_valid);
      ring_count <= ring_count + 3'(release_added) - 3'(lk_rel1_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (release_added) begin
      ring_commit[ring_wr] <= rs_commit;
      ring_head[ring_wr] <= rs_head;
      ring_qid[ring_wr] <= release_qid;
      ring_cells[ring_wr] <= rs_release;
      ring_carve[ring_wr] <= rs_carve;
    end
  end

  a_release_ring_room :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      release_added |-> ring_count < 3'(RING));

  a_release_in_order :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      lk_rel1_valid |-> ring_count != '0 && lk_rel1_qid == ring_qid[ring_rd] && lk_rel1_cells == ring_cells[ring_rd]);

  a_surplus_before_read :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      bf_rd_fire |-> !surplus_owed[bf_rd_cell]);

  // every cell read of a packet carries the enqueue depth of its decision
  logic [DEPTH_W-1:0] head_enqd[CELLS];
  logic [DEPTH_W-1:0] packet_enqd_q;
  wire [DEPTH_W-1:0] read_enqd = lk_rd_side[ENQD_LSB+:DEPTH_W];

  always_ff @(posedge clk) begin
    if (res_valid && rs_commit) head_enqd[rs_head] <= rs_enqd;
    if (lk_rd_valid && bf_rd_ready && lk_rd_side[RS_FIRST]) packet_enqd_q <= read_enqd;
  end

  a_read_enqd_first :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      lk_rd_valid && lk_rd_side[RS_FIRST] |-> read_enqd == head_enqd[lk_rd_cell]);

  a_read_enqd_rest :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      lk_rd_valid && !lk_rd_side[RS_FIRST] |-> read_enqd == packet_enqd_q);

  // carved bit of each packet, from its decision to every release
  // The decisions of each port are kept in order until the port's packet is
  // resolved. From the commit on, the bit is kept by the packet's head cell,
  // and from a read on by the cell read.
  localparam int DEC_RING = 2 * DEC_DEPTH;
  localparam int DR_W = $clog2(DEC_RING);
  // sized for the four ports a port number can name
  logic dec_carve[4][DEC_RING];
  logic [DR_W-1:0] dec_wr[4];
  logic [DR_W-1:0] dec_rd[4];
  logic head_carve[CELLS];
  logic cell_carve[CELLS];
  logic walk_carve_q;
  logic [7:0] charge_q;
  wire [1:0] dec_port = ad_dec_data[DEC_PORT_LSB+:2];
  wire dec_carve_bit = ad_dec_data[DEC_CARVE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        dec_wr[p] <= '0;
        dec_rd[p] <= '0;
      end
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (ad_dec_valid && dec_port == 2'(p)) dec_wr[p] <= dec_wr[p] + 1'b1;
        if (res_pop[p]) dec_rd[p] <= dec_rd[p] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (ad_dec_valid && dec_port == 2'(p)) dec_carve[p][dec_wr[p]] <= dec_carve_bit;
    end
    if (res_valid && rs_commit) head_carve[rs_head] <= rs_carve;
    if (wk_pkt_pop) walk_carve_q <= head_carve[wk_pkt_head];
    if (lk_rd_valid && bf_rd_ready) cell_carve[lk_rd_cell] <= lk_rd_rl[RL_CARVE];
    if (res_valid) charge_q <= rs_charge;
  end

  // only an admitted packet is carved
  a_carve_admitted :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      ad_dec_valid && dec_carve_bit |-> ad_dec_data[DEC_ADMIT]);

  a_carve_resolved :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      res_valid |-> rs_carve == dec_carve[res_port][dec_rd[res_port]]);

  a_carve_commit :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      res_valid && rs_commit |=> cm_valid_q && cm_desc_q[PD_CARVE] == $past(rs_carve));

  // the host sees a charge of 0 for a carved packet
  a_carve_charge_field :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      cm_valid_q |-> cm_desc_q[PD_CELLS_LSB+:8] == (cm_desc_q[PD_CARVE] ? 8'd0 : charge_q));

  a_carve_desc_write :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      desc_write |-> desc_write_desc[PD_CARVE] == head_carve[desc_write_head]);

  a_carve_walk :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      wk_pkt_pop |-> wk_pkt_desc[PD_CARVE] == head_carve[wk_pkt_head]);

  a_carve_read_tag :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      lk_rd_valid |-> lk_rd_rl[RL_CARVE] == walk_carve_q);

  a_carve_rel0 :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      lk_rel0_valid |-> lk_rel0_carve == cell_carve[bf_rd_cell]);

  a_carve_rel1 :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      lk_rel1_valid |-> lk_rel1_carve == ring_carve[ring_rd]);

  // a carved packet never charged its qp, so a failed one sends no uncharge
  a_carve_no_unch :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      res_valid && rs_carve |-> !un_push_valid);

  // resolution never waits for the rollback or for room in the uncharge
  // queue, so a packet is resolved in every cycle in which a port has one ready
  a_resolve_never_waits :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) (|pt_res_ready) |-> res_valid);

  a_unch_room :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) un_push_valid |-> un_push_ready);

  // uncharge handshake
  a_unch_hold :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      lk_unch_valid && !qc_unch_ready |=> lk_unch_valid && $stable(lk_unch_data));

endmodule

bind kp_link kp_link_chk #(
    .NUM_PORTS(NUM_PORTS),
    .BANKS(BANKS),
    .ROWS(ROWS),
    .RS_W(KP_RS_W),
    .RS_FIRST(KP_RS_FIRST),
    .ENQD_LSB(KP_RS_ENQD_LSB),
    .DEPTH_W(KP_DEPTH_W),
    .DEC_W(KP_DEC_W),
    .DEC_PORT_LSB(KP_DEC_PORT_LSB),
    .DEC_ADMIT(KP_DEC_ADMIT),
    .DEC_CARVE(KP_DEC_CARVE),
    .DEC_DEPTH(DEC_DEPTH),
    .PD_W(KP_PD_W),
    .PD_CELLS_LSB(KP_PD_META_LSB + KP_HM_CELLS_LSB - KP_HM_LEN_LSB),
    .PD_CARVE(KP_PD_CARVE),
    .RL_W(KP_RL_W),
    .RL_CARVE(KP_RL_CARVE)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .bf_wr_valid(bf_wr_valid),
    .bf_wr_write(bf_wr_write),
    .bf_wr_cell(bf_wr_cell),
    .bf_wr_nofree(bf_wr_nofree),
    .lk_fl_avail(lk_fl_avail),
    .lk_fl_head(lk_fl_head),
    .lk_bank_free_nz(lk_bank_free_nz),
    .lk_bank_live(lk_bank_live),
    .bf_bank_sleep(bf_bank_sleep),
    .bf_bank_awake(bf_bank_awake),
    .bf_rd_fire(bf_rd_fire),
    .bf_rd_cell(bf_rd_cell),
    .rb_free_valid(rb_free_valid),
    .rb_free_cell(rb_free_cell),
    .lk_used_cells(lk_used_cells),
    .lk_held_cells(lk_held_cells),
    .res_valid(res_valid),
    .rs_admit(rs_admit),
    .rs_vd_good(rs_vd_good),
    .rs_failed(rs_failed),
    .rs_cells(rs_cells),
    .rb_job_valid(u_roll.rb_job_valid),
    .rb_job_back(u_roll.rb_job_back),
    .pt_held_inc(pt_held_inc),
    .pt_held_dec(pt_held_dec),
    .pt_held_void(pt_held_void),
    .sc_deq_valid(sc_deq_valid),
    .sc_deq_qid(sc_deq_qid),
    .sc_deq_pick(sc_deq_pick),
    .lk_deq_ready(lk_deq_ready),
    .lk_q_nonempty(lk_q_nonempty),
    .lk_deq_done(lk_deq_done),
    .sc_rd_room(sc_rd_room),
    .lk_rd_valid(lk_rd_valid),
    .lk_rd_cell(lk_rd_cell),
    .bf_rd_ready(bf_rd_ready),
    .lk_rel0_valid(lk_rel0_valid),
    .lk_rd_side(lk_rd_side),
    .rs_commit(rs_commit),
    .rs_head(rs_head),
    .rs_port(rs_port),
    .rs_aprio(rs_aprio),
    .rs_release(rs_release),
    .rs_enqd(rs_enqd),
    .lk_rel1_valid(lk_rel1_valid),
    .lk_rel1_qid(lk_rel1_qid),
    .lk_rel1_cells(lk_rel1_cells),
    .lk_unch_valid(lk_unch_valid),
    .lk_unch_data(lk_unch_data),
    .qc_unch_ready(qc_unch_ready),
    .ad_dec_valid(ad_dec_valid),
    .ad_dec_data(ad_dec_data),
    .res_pop(res_pop),
    .res_port(2'(res_port)),
    .rs_carve(rs_carve),
    .rs_charge(rs_charge),
    .cm_valid_q(cm_valid_q),
    .cm_desc_q(cm_desc_q),
    .un_push_valid(u_rel.un_push_valid),
    .desc_write(u_queue.desc_write),
    .desc_write_head(u_queue.cm_old_tail),
    .desc_write_desc(u_queue.tail_desc_all[u_queue.cm_index*KP_PD_W+:KP_PD_W]),
    .wk_pkt_pop(wk_pkt_pop),
    .wk_pkt_head(wk_pkt_head),
    .wk_pkt_desc(wk_pkt_desc),
    .lk_rd_rl(lk_rd_rl),
    .lk_rel0_carve(lk_rel0_carve),
    .lk_rel1_carve(lk_rel1_carve),
    .un_push_ready(unch_ready),
    .pt_res_ready(pt_res_ready)
);
