package kp_cg_pkg;

  // clock-gate instances of the design, each counted once at time zero
  int gates_found = 0;

endpackage
