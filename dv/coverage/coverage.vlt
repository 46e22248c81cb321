// Coverage scope

`verilator_config

// Count design lines only. Cover properties of rtl/check are user points and
// stay counted whatever their lines.
coverage_off -file "*dv/*"
coverage_off -file "*rtl/check/*"
