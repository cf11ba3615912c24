module kp_csr_decode (
    addr,
    dec_global,
    dec_port,
    dec_queue,
    dec_pstat,
    dec_gstat,
    dec_drop,
    dec_hit,
    dec_word,
    dec_port_idx,
    dec_prio,
    dec_counter,
    dec_qid,
    dec_reason,
    dec_high
);

  parameter NUM_PORTS = 1;

  // verilator lint_off UNUSEDPARAM
  `include "kp_params.vh"
  `include "kp_regs.vh"
  `include "kp_stats.vh"
  // verilator lint_on UNUSEDPARAM

  localparam NQ = NUM_PORTS * KP_PRIOS;
  localparam [3:0] GLOBAL_UNUSED = KP_REG_QP_ECN_SLOPE[5:2] + 4'd1;
  localparam [4:0] PORT_LAST = KP_REG_P_CARVE_USED[6:2];
  localparam [2:0] QUEUE_UNUSED = 3'd7;
  localparam [3:0] GSTAT_USED = KP_GS_DROP_OVERRUN + 1;
  localparam [2:0] PORT_COUNT = NUM_PORTS[2:0];
  localparam [5:0] QUEUE_COUNT = NQ[5:0];

  // the two low address bits are ignored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [KP_AXIL_ADDR_W-1:0] addr;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire dec_global;
  output wire dec_port;
  output wire dec_queue;
  output wire dec_pstat;
  output wire dec_gstat;
  output wire dec_drop;
  output wire dec_hit;
  output wire [4:0] dec_word;
  output wire [KP_PORT_W-1:0] dec_port_idx;
  output wire [KP_PRIO_W-1:0] dec_prio;
  output wire [4:0] dec_counter;
  output wire [KP_QID_W-1:0] dec_qid;
  output wire [1:0] dec_reason;
  output wire dec_high;

  // regions
  wire in_global = addr[15:7] == 9'd0;
  wire in_port_block = (addr[15:12] == KP_REG_PORT_BASE[15:12]) && ({1'b0, addr[11:10]} < PORT_COUNT);
  wire in_port_regs = in_port_block && (addr[9:7] == 3'd0) && (addr[6:2] <= PORT_LAST);
  wire in_queue_regs = in_port_block && (addr[9:8] == 2'b01);
  wire in_pstat = (addr[15:10] == KP_REG_PSTAT_BASE[15:10]) && ({1'b0, addr[9:8]} < PORT_COUNT) &&
      (addr[7:3] < KP_PS_COUNT);
  wire in_gstat = addr[15:7] == KP_REG_GSTAT_BASE[15:7];
  wire in_drop = (addr[15:10] == KP_REG_DSTAT_BASE[15:10]) && ({1'b0, addr[9:5]} < QUEUE_COUNT);

  // holes inside the regions
  // SHARED_USED fills the last global word, so the gap below the DRR quanta is the only hole
  wire global_hit = in_global && (addr[6:2] != {1'b0, GLOBAL_UNUSED});
  wire queue_hit = in_queue_regs && (addr[4:2] != QUEUE_UNUSED);
  wire gstat_hit = in_gstat && (addr[6:3] < GSTAT_USED);

  assign dec_global = global_hit;
  assign dec_port = in_port_regs;
  assign dec_queue = queue_hit;
  assign dec_pstat = in_pstat;
  assign dec_gstat = gstat_hit;
  assign dec_drop = in_drop;
  assign dec_hit = global_hit || in_port_regs || queue_hit || in_pstat || gstat_hit || in_drop;
  assign dec_word = addr[6:2];
  assign dec_port_idx = in_pstat ? addr[9:8] : addr[11:10];
  assign dec_prio = addr[7:5];
  assign dec_counter = addr[7:3];
  assign dec_qid = addr[9:5];
  assign dec_reason = addr[4:3];
  assign dec_high = addr[2];

endmodule
