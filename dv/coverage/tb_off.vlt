`verilator_config
// Line and branch coverage off for the test benches' own code (the report counts the points
// of rtl/ only); the covergroups of dv/ keep their bins (user coverage is not affected).
coverage_off -file "dv/*"
coverage_off -file "*/dv/*"
