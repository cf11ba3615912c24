module kp_csr_stats_chk #(
    parameter int NUM_PORTS = 1,
    parameter int PS_COUNT = 30,
    parameter int CARVE_ADMIT = 28,
    parameter int CARVE_MISS = 29
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic [   NUM_PORTS*PS_COUNT-1:0] port_inc,
    input logic [NUM_PORTS*PS_COUNT*64-1:0] port_count
);

  // a carve counter steps by exactly its event of the cycle before, the carry included
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    for (genvar index = CARVE_ADMIT; index <= CARVE_MISS; index++) begin : g_counter
      localparam int C = port * PS_COUNT + index;

      a_counts_every_event :
      assert property (@(posedge clk) disable iff (!rst_n || kp_scan_pkg::scan_dirty)
          1'b1 |=> port_count[C*64+:64] == 64'($past(port_count[C*64+:64]) + $past(port_inc[C])));
    end
  end

endmodule

bind kp_csr_stats kp_csr_stats_chk #(
    .NUM_PORTS(NUM_PORTS),
    .PS_COUNT(KP_PS_COUNT),
    .CARVE_ADMIT(KP_PS_CARVE_ADMIT),
    .CARVE_MISS(KP_PS_CARVE_MISS)
) u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .port_inc(port_inc),
    .port_count(port_count)
);
