// Refresh bound of the PFC generator, one port at both MAC widths.
// Every input is free except REFRESH, which is taken during reset, held, and kept at
// REFRESH_MAX or less so that several refresh periods fit in the bmc depth of kp_pfc.sby.
// The property: while any priority of the port is in XOFF, a frame request, which
// carries every paused priority, is raised within the refresh period, not counting
// cycles in which a frame is still being sent.
// A second property: a lossless priority leaves XOFF only from a cycle with no headroom
// cells, an occupancy below FLOOR + XON or of zero, and no decision of its queue, unless
// the storm watchdog takes it out.
// CHECK_REFRESH and CHECK_LEAVE keep the assertions of each property, so that the prove
// tasks can take them one group at a time.
module kp_pfc_formal #(
    parameter int MAC_W = 512,
    parameter bit CHECK_REFRESH = 1'b1,
    parameter bit CHECK_LEAVE = 1'b1
) (
    input logic clk,
    input logic [8*15-1:0] in_occ,
    input logic [7:0] in_hdrm_nz,
    input logic [7:0] in_pending,
    input logic in_enq_valid,
    input logic [4:0] in_enq_qid,
    input logic in_enq_hdrm,
    input logic in_rel_valid,
    input logic [4:0] in_rel_qid,
    input logic [8*15-1:0] in_floor,
    input logic [8*15-1:0] in_xoff,
    input logic [8*15-1:0] in_xon,
    input logic [7:0] in_lossless,
    input logic [15:0] in_quanta,
    input logic [19:0] in_refresh,
    input logic [3:0] in_wd_time,
    input logic in_tick,
    input logic in_gnt,
    input logic in_tready
);

  localparam int KEEP_W = MAC_W / 8;
  localparam int REFRESH_MAX = 6;

  // reset for the first two cycles
  logic [1:0] boot_q = 2'd0;
  always_ff @(posedge clk) begin
    if (boot_q != 2'd2) boot_q <= boot_q + 2'd1;
  end
  wire rst_n = boot_q == 2'd2;

  // REFRESH is taken during reset and held
  logic [19:0] refresh_q;
  always_ff @(posedge clk) begin
    if (!rst_n) refresh_q <= in_refresh;
  end
  always_comb begin
    assume (in_refresh <= REFRESH_MAX);
    if (rst_n) assume (refresh_q <= REFRESH_MAX);
  end

  wire pfc_req;
  wire [MAC_W-1:0] pfc_tdata;
  wire [KEEP_W-1:0] pfc_tkeep;
  wire pfc_tvalid;
  wire pfc_tlast;
  wire [7:0] pf_xoff;
  wire [7:0] pf_drop_mode;
  wire [1:0] pf_ev;
  wire pf_ev_storm;
  wire pf_busy;

  kp_pfc #(
      .NUM_PORTS(1),
      .MAC_W(MAC_W)
  ) u_pfc (
      .clk(clk),
      .scan_en(1'b0),
      .rst_n(rst_n),
      .ad_pp_occ(in_occ),
      .ad_pp_hdrm_nz(in_hdrm_nz),
      .ad_pp_pending(in_pending),
      .ad_enq_valid(in_enq_valid),
      .ad_enq_qid(in_enq_qid),
      .ad_enq_hdrm(in_enq_hdrm),
      .lk_rel0_valid(in_rel_valid),
      .lk_rel0_qid(in_rel_qid),
      .cs_floor(in_floor),
      .cs_xoff(in_xoff),
      .cs_xon(in_xon),
      .cs_lossless_mask(in_lossless),
      .cs_mac_addr(48'h02_00_00_00_00_01),
      .cs_pause_quanta(in_quanta),
      .cs_refresh(refresh_q),
      .cs_wd_time({12'd0, in_wd_time}),
      .cs_tick(in_tick),
      .pfc_req(pfc_req),
      .pfc_gnt(in_gnt),
      .pfc_tdata(pfc_tdata),
      .pfc_tkeep(pfc_tkeep),
      .pfc_tvalid(pfc_tvalid),
      .pfc_tready(in_tready),
      .pfc_tlast(pfc_tlast),
      .pf_xoff(pf_xoff),
      .pf_drop_mode(pf_drop_mode),
      .pf_ev(pf_ev),
      .pf_ev_storm(pf_ev_storm),
      .pf_busy(pf_busy)
  );

  // cycles with a priority paused, no request and no frame on the way
  logic [ 7:0] wait_q;
  logic [ 7:0] grants_q;
  wire  [19:0] bound = (refresh_q > 20'd2) ? refresh_q : 20'd2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q   <= 8'd0;
      grants_q <= 8'd0;
    end else begin
      if ((pf_xoff == 8'd0) || pfc_req) wait_q <= 8'd0;
      else if (!pfc_tvalid && wait_q != 8'hFF) wait_q <= wait_q + 8'd1;
      if (pfc_req && in_gnt && (pf_xoff != 8'd0) && grants_q != 8'hFF) grants_q <= grants_q + 8'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && CHECK_REFRESH) begin
      assert ({12'd0, wait_q} < bound);
      assert ((pf_xoff & pf_drop_mode) == 8'd0);
      assert (!(pfc_req && pfc_tvalid));
    end
  end

  // a leave comes from a cycle that met the condition, with no decision of the queue;
  // the storm watchdog is told apart by the drop mode it sets with the leave
  logic [7:0] xoff_q;
  logic [7:0] lossless_q;
  logic [7:0] pending_q;
  logic [7:0] hdrm_nz_q;
  logic [7:0] below_q;
  logic [7:0] below;
  wire  [7:0] left = xoff_q & ~pf_xoff & lossless_q & ~pf_drop_mode;

  for (genvar i = 0; i < 8; i++) begin : g_below
    assign below[i] = ({1'b0, in_occ[i*15+:15]} < {1'b0, in_floor[i*15+:15]} + {1'b0, in_xon[i*15+:15]})
        || (in_occ[i*15+:15] == 15'd0);
  end

  always_ff @(posedge clk) begin
    xoff_q <= pf_xoff;
    lossless_q <= in_lossless;
    pending_q <= in_pending;
    hdrm_nz_q <= in_hdrm_nz;
    below_q <= below;
  end

  always_ff @(posedge clk) begin
    if (rst_n && CHECK_LEAVE) begin
      assert ((left & (pending_q | hdrm_nz_q | ~below_q)) == 8'd0);
    end
  end

  // reachability: a paused port refreshed twice, and a storm
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (grants_q == 8'd3 && pf_xoff != 8'd0 && refresh_q == 20'(REFRESH_MAX));
      cover (pf_ev_storm);
      cover ((xoff_q & pf_xoff & lossless_q & pending_q & ~hdrm_nz_q & below_q) != 8'd0);
    end
  end

endmodule
