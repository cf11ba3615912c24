module kp_sched_chk #(
    parameter int NQ = 8
) (
    input logic         clk,
    input logic         rst_n,
    input logic [NQ-1:0] lk_q_nonempty,
    input logic         sc_deq_valid,
    input logic [4:0]   sc_deq_qid,
    input logic [NQ-1:0] sc_deq_pick,
    input logic         lk_deq_ready,
    input logic         cs_qstopped,
    input logic [511:0] host_tdata,
    input logic [63:0]  host_tkeep,
    input logic         host_tvalid,
    input logic         host_tready,
    input logic         host_tlast,
    input logic [95:0]  host_tuser,
    input logic         cr_tready,
    input logic         sc_cr_valid,
    input logic         qc_cr_ready,
    input logic [47:0]  sc_cr_data
);

  // dequeue requests
  a_deq_ready :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) sc_deq_valid |-> lk_deq_ready);

  a_deq_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      sc_deq_valid |-> (int'(sc_deq_qid) < NQ) && lk_q_nonempty[int'(sc_deq_qid) % NQ]);

  a_deq_not_twice :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      sc_deq_valid |=> !(sc_deq_valid && (sc_deq_qid == $past(sc_deq_qid))));

  // host stream
  a_host_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) host_tvalid && !host_tready |=> host_tvalid);

  a_host_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      host_tvalid && !host_tready |=> $stable(host_tdata) && $stable(host_tkeep) &&
      $stable(host_tlast) && $stable(host_tuser));

  a_host_keep_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      host_tvalid |-> (host_tkeep != 64'd0) && ((host_tkeep & (host_tkeep + 64'd1)) == 64'd0));

  a_host_keep_full :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      host_tvalid && !host_tlast |-> host_tkeep == {64{1'b1}});

  a_host_user_spare :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) host_tvalid |-> !host_tuser[94]);

  // packet length and trailer, from the first beat's length field and flag
  logic in_packet;
  logic pkt_telem;
  logic [13:0] pkt_len;
  int beat_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet  <= 1'b0;
      beat_index <= 0;
    end else if (host_tvalid && host_tready) begin
      if (!in_packet) begin
        pkt_telem <= host_tuser[93];
        pkt_len   <= host_tuser[18:5];
      end
      in_packet  <= !host_tlast;
      beat_index <= host_tlast ? 0 : beat_index + 1;
    end
  end

  logic cur_telem;
  int cur_bytes;
  int trailer_beat;
  int trailer_byte;

  always_comb begin
    cur_telem = in_packet ? pkt_telem : host_tuser[93];
    cur_bytes = int'(in_packet ? pkt_len : host_tuser[18:5]) + (cur_telem ? 4 : 0);
    trailer_beat = (cur_bytes - 4) / 64;
    trailer_byte = (cur_bytes - 4) % 64;
  end

  a_host_telem_first :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      host_tvalid && in_packet |-> !host_tuser[93]);

  a_host_beats :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      host_tvalid |-> host_tlast == (beat_index == (cur_bytes + 63) / 64 - 1));

  a_host_last_keep :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      host_tvalid && host_tlast |-> $countones(host_tkeep) == (cur_bytes - 1) % 64 + 1);

  // the reserved high nibble of the trailer word is byte F, bits 7:4
  a_trailer_reserved :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      host_tvalid && cur_telem && (beat_index == trailer_beat) |-> host_tdata[trailer_byte*8+4+:4] == 4'd0);

  a_host_ecc_last :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) host_tvalid && !host_tlast |-> !host_tuser[95]);

  // credit returns
  a_cr_stopped :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) cs_qstopped |-> !cr_tready);

  // the one-hot pick matches the queue number
  a_deq_pick :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      sc_deq_pick == (sc_deq_valid ? NQ'(1) << (int'(sc_deq_qid) % NQ) : '0));

  a_cr_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty) sc_cr_valid && !qc_cr_ready |=> sc_cr_valid);

  a_cr_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
      sc_cr_valid && !qc_cr_ready |=> $stable(sc_cr_data));

endmodule

bind kp_sched kp_sched_chk #(
    .NQ(NQ)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .lk_q_nonempty(lk_q_nonempty),
    .sc_deq_valid (sc_deq_valid),
    .sc_deq_qid   (sc_deq_qid),
    .sc_deq_pick  (sc_deq_pick),
    .lk_deq_ready (lk_deq_ready),
    .cs_qstopped  (cs_qstopped),
    .host_tdata   (host_tdata),
    .host_tkeep   (host_tkeep),
    .host_tvalid  (host_tvalid),
    .host_tready  (host_tready),
    .host_tlast   (host_tlast),
    .host_tuser   (host_tuser),
    .cr_tready    (cr_tready),
    .sc_cr_valid  (sc_cr_valid),
    .qc_cr_ready  (qc_cr_ready),
    .sc_cr_data   (sc_cr_data)
);
