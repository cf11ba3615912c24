`verilator_config

// make coverage counts lines and branches of rtl/ alone, so the checkers, the
// unit testbenches and Verilator's own std package are built without line
// coverage. Their covergroups keep their bins.
coverage_off -file "dv/*"
coverage_off -file "*/verilated_std.sv"
