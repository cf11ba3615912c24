`verilator_config

// Every waiver sits below a comment that gives its reason, and a blank line
// ends the reason. Lines of the form "// slang: OPTION" pass OPTION to slang.

// The shared localparam files are included whole by every module, which reads
// only a few of their names. Verilator reports these against the including
// file, so they are matched by the KP_ prefix of the shared names.
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'KP_*'"
