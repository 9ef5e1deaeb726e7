// ============================================================================
// coverage.vlt : checkers without line and branch counters
// ============================================================================

`verilator_config

// The assertion checkers are not counted, so their counters would only slow the models.
coverage_off -file "*_checker.sv"
