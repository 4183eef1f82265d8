`verilator_config
// Only the RTL is measured. Benches, property modules and macro models get no line or
// branch points, which also keeps the long initial blocks of the benches quick to compile.
// Covergroups of the benches keep their bins.
coverage_off -file "*dv/*"
coverage_off -file "*rtl/macros/*"
