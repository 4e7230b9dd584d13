`verilator_config

// Count lines and branches of the design only. The cover properties of the
// checkers are user coverage and stay on.
coverage_off -file "*/dv/*"
coverage_off -file "*/rtl/sim/*"
