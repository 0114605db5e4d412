`verilator_config
// Generated constant tables, left out of the figures by dv/coverage_exclusions.txt
coverage_off -file "*rtl/core/ipk_ucode_rom.sv"
coverage_off -file "*rtl/core/ipk_curve_rom.sv"
