`verilator_config
// Code coverage is collected for the design (rtl/) only: the testbench, the unit testbenches
// and Verilator's own library carry no line or branch points. Their covergroups still count.
coverage_off -file "dv/*"
coverage_off -file "*/verilated_std.sv"
