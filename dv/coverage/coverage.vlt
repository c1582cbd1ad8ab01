`verilator_config
// Only the RTL and the cover points are measured. Counting testbench and model lines
// would cost simulation time for figures that nobody reads.
coverage_off -file "dv/tb/*"
coverage_off -file "dv/unit/*"
coverage_off -file "dv/cluster/*"
coverage_off -file "dv/model/*"
