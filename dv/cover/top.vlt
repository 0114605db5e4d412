`verilator_config
// The core's units are counted in the unit and core-level tests. Counting them in four cores
// here too would make the top-level model several times slower to build and run.
coverage_off -file "*rtl/core/*"
