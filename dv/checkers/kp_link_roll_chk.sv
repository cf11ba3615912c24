module kp_link_roll_chk #(
    parameter int NUM_PORTS = 1,
    parameter int LOG_DEPTH = 1024,
    parameter int JOB_DEPTH = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic rb_job_valid,
    input logic [7:0] rb_job_cells,
    input logic jin_valid_q,
    input logic [$clog2(JOB_DEPTH):0] jw_q,
    input logic [$clog2(JOB_DEPTH):0] jr_q,
    input logic fetch_q,
    input logic [1:0] head_count_q,
    input logic [1:0] head_after_pop,
    input logic act_q,
    input logic [1:0] act_port_q,
    input logic [$clog2(LOG_DEPTH):0] rd_ptr_q,
    input logic [NUM_PORTS*($clog2(LOG_DEPTH)+1)-1:0] wp_all,
    input logic [NUM_PORTS*($clog2(LOG_DEPTH)+1)-1:0] fp_all,
    input logic rb_free_valid,
    input logic rd_valid_q,
    input logic rb_parity_err
);

  localparam int LP_W = $clog2(LOG_DEPTH) + 1;
  localparam int JP_W = $clog2(JOB_DEPTH) + 1;

  a_job_cells :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) rb_job_valid |-> rb_job_cells != '0);

  // the job ram is never written past its room
  a_job_room :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      jin_valid_q |-> JP_W'(jw_q - jr_q) < JP_W'(JOB_DEPTH));

  a_head_room :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) fetch_q |-> head_after_pop < 2'd2);

  a_head_count :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) head_count_q <= 2'd2);

  // A port's log holds its cells from the oldest one a job still needs to the
  // last written. The jobs never claim a cell not yet logged, and the log never
  // overwrites a cell that a job still needs.
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    wire [LP_W-1:0] wp = wp_all[p*LP_W+:LP_W];
    wire [LP_W-1:0] fp = fp_all[p*LP_W+:LP_W];
    wire [LP_W-1:0] keep = (act_q && act_port_q == 2'(p)) ? rd_ptr_q : fp;

    a_claim_logged :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
        32'(LP_W'(wp - fp)) <= LOG_DEPTH);

    a_log_room :
    assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
        32'(LP_W'(wp - keep)) <= LOG_DEPTH);
  end

  a_free_after_read :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) rb_free_valid == rd_valid_q);

`ifndef KP_CHK_ALLOW_PARITY
  a_no_parity_err :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) !rb_parity_err);
`endif

endmodule

bind kp_link_roll kp_link_roll_chk #(
    .NUM_PORTS(NUM_PORTS),
    .LOG_DEPTH(LOG_DEPTH),
    .JOB_DEPTH(JOB_DEPTH)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rb_job_valid(rb_job_valid),
    .rb_job_cells(rb_job_cells),
    .jin_valid_q(jin_valid_q),
    .jw_q(jw_q),
    .jr_q(jr_q),
    .fetch_q(fetch_q),
    .head_count_q(head_count_q),
    .head_after_pop(head_after_pop),
    .act_q(act_q),
    .act_port_q(2'(act_port_q)),
    .rd_ptr_q(rd_ptr_q),
    .wp_all(wp_q),
    .fp_all(fp_q),
    .rb_free_valid(rb_free_valid),
    .rd_valid_q(rd_valid_q),
    .rb_parity_err(rb_parity_err)
);
