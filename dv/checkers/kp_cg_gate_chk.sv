module kp_cg_gate_chk;

  initial begin
    kp_cg_pkg::gates_found++;
  end

endmodule

bind kp_clock_gate kp_cg_gate_chk u_cg_chk ();
