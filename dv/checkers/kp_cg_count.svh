if (CG_PORTS != NUM_PORTS) begin : g_port_mismatch
  $error("kp_cg_monitor: the table names %0d ports, the build has %0d", CG_PORTS, NUM_PORTS);
end

// a gate runs when its own enable and every gate above it are on
logic [CG_GATES-1:0] gate_on;
longint off_bits;

always_comb begin
  off_bits = 0;
  for (int gate = 0; gate < CG_GATES; gate++) begin
    if (CG_PARENT[gate] < 0) begin
      gate_on[gate] = cg_enable[gate];
    end else begin
      gate_on[gate] = cg_enable[gate] && gate_on[CG_PARENT[gate]];
    end
    if (!gate_on[gate]) begin
      off_bits += CG_BITS[gate];
    end
  end
end

always_ff @(posedge clk or negedge rst_n) begin
  if (!rst_n) begin
    cg_total_q <= '0;
    cg_off_q   <= '0;
  end else begin
    cg_total_q <= cg_total_q + 64'(CG_TOTAL_BITS);
    cg_off_q   <= cg_off_q + 64'(off_bits);
  end
end

// per-port clocks
always_comb begin
  for (int port = 0; port < NUM_PORTS; port++) begin
    cg_port_rx_on[port]  = |(gate_on & CG_RX_MASK[port]);
    cg_port_pfc_on[port] = |(gate_on & CG_PFC_MASK[port]);
  end
end

// The table must come from the RTL that is simulated, so the digest that
// cg_table.py wrote into it is compared with the one of the compiled sources,
// which the power tests pass in KP_CG_RTL_DIGEST.
initial begin
`ifdef KP_CG_RTL_DIGEST
  if (CG_RTL_DIGEST != 64'h`KP_CG_RTL_DIGEST) begin
    $fatal(1, "kp_cg_monitor: the clock-gate table was generated from other RTL (digest %h, sources %h); run make cg-tables",
           CG_RTL_DIGEST, 64'h`KP_CG_RTL_DIGEST);
  end
`else
  $fatal(1, "kp_cg_monitor: KP_CG_RTL_DIGEST is not defined, so the clock-gate table cannot be checked against the RTL");
`endif
end

// Every gate instance counts itself in an initial block. The check waits for
// #0 so that it runs after all of them, and a gate that the table does not
// hold ends the simulation before the first cycle.
initial begin
  #0;
  if (kp_cg_pkg::gates_found != CG_GATES) begin
    $fatal(1, "kp_cg_monitor: the design has %0d clock gates, the table %0d; run make cg-tables",
           kp_cg_pkg::gates_found, CG_GATES);
  end
end
