// Coverage settings
`verilator_config

// Count the RTL only, which also keeps the builds small
coverage_off -file "*dv/*"
