`verilator_config
// No line or branch coverage in testbench code, bound checkers or their binds.
// The cover properties keep their user coverage.
coverage_off -file "dv/*"
coverage_off -file "*_checker.sv"
coverage_off -file "*_bind.sv"
