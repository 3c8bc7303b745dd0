`verilator_config

// Count the RTL only: the testbench and the models of the SRAM macros are not taped out
coverage_off -file "dv/*"
coverage_off -file "rtl/macro/*"
