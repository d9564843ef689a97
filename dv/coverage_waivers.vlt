`verilator_config

// Memory macro models, narrow top and unit testbenches are simulation code,
// so only rtl/ is measured.
coverage_off -file "*dv/*"
