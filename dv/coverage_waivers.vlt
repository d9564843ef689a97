`verilator_config

// Memory macro models, narrow top and unit testbenches are simulation code,
// so only rtl/ is measured.
coverage_off -file "*dv/*"

// CONSTANT FUNCTIONS
// Each range below is a function that only a localparam calls, so it runs
// during elaboration and never in simulation. The report checks that every
// range still begins with function and ends with endfunction.

// The LFSR tap table, read once for Width
coverage_off -file "*rtl/rcc_lfsr.sv" -lines 14-51

// The RAM wrapper's macro shape tables and the shape search over them
coverage_off -file "*rtl/rcc_ram_sp.sv" -lines 25-95

// The reciprocal seed table
coverage_off -file "*rtl/rcc_rate_unit.sv" -lines 59-69

// The Newton step's base and slope table, built from the seed table
coverage_off -file "*rtl/rcc_rate_unit.sv" -lines 75-87
