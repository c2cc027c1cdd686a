`verilator_config

// COUNT THE RTL ONLY
coverage_off -file "*/dv/*"
coverage_off -file "*/rtl/chk/*"
