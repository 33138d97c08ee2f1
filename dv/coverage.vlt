`verilator_config
// Coverage is measured over the RTL alone, so the testbenches and the PHY and DIMM models carry
// no coverage points. Their builds and runs are cheaper for it, and the report is unchanged.
coverage_off -file "*dv/*"
