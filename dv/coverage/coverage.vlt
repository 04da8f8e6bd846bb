`verilator_config

// The report counts lines and branches of rtl/ alone, so the checkers, macro models and
// testbenches get no line or branch points. Their cover properties are still counted.
// Without this the return-stack checker's unrolled search puts about 50,000 lines of C++ in
// one function that the compiler cannot split.
coverage_off -file "*rtl/chk/*"
coverage_off -file "*rtl/sim/*"
coverage_off -file "*dv/*"
