`verilator_config

// Testbench and checkers count no line or branch points, only their cover properties
coverage_off -file "dv/*"
