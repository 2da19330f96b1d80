`verilator_config
// Keep testbench code out of line coverage, which measures the RTL only.
// Cover points written in the testbench are still counted.
coverage_off -file "*dv/*"
