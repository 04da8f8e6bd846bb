`verilator_config

// The RTL's warnings are the lint target's job, so the simulation build stops only on the
// testbench's own.
lint_off -file "rtl/*"
lint_off -file "*/rtl/*"
