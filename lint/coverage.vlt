`verilator_config

// Count lines and branches of the RTL only
// The testbenches, checkers and macro models are not measured, and their counters slowed every
// coverage run. Cover properties of the checkers are kept, because they are user coverage.
coverage_off -file "*dv/*"
