module kp_cg_monitor #(
    parameter int NUM_PORTS = 1,
    parameter int BANKS = 8
) (
    input  logic                 clk,
    input  logic                 rst_n,
    input  logic [    BANKS-1:0] bank_sleep,
    input  logic [          4:0] wfifo_count,
    output logic [         63:0] cg_total_q,
    output logic [         63:0] cg_off_q,
    output logic [          7:0] cg_banks_asleep,
    output logic [          7:0] cg_wfifo_count,
    output logic [NUM_PORTS-1:0] cg_port_rx_on,
    output logic [NUM_PORTS-1:0] cg_port_pfc_on
);

  // table of the build, and the counts taken from it
  if (NUM_PORTS == 1) begin : g_table
`include "kp_cg_table_kp1.svh"
`include "kp_cg_count.svh"
  end else if (NUM_PORTS == 4) begin : g_table
`include "kp_cg_table_kp4.svh"
`include "kp_cg_count.svh"
  end else begin : g_no_table
    $error("kp_cg_monitor: no clock-gate table for NUM_PORTS=%0d", NUM_PORTS);
  end

  // buffer state
  assign cg_banks_asleep = 8'($countones(bank_sleep));
  assign cg_wfifo_count  = 8'(wfifo_count);

endmodule

bind kp_top kp_cg_monitor #(
    .NUM_PORTS(NUM_PORTS)
) u_cg_monitor (
    .clk(clk),
    .rst_n(rst_sync_n),
    .bank_sleep(bf_bank_sleep),
    .wfifo_count(u_buf.u_wr.bf_fifo_count),
    .cg_total_q(),
    .cg_off_q(),
    .cg_banks_asleep(),
    .cg_wfifo_count(),
    .cg_port_rx_on(),
    .cg_port_pfc_on()
);
