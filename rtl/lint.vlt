`verilator_config
// every module reads the shared include files and uses only some of their constants
lint_off -rule UNUSEDPARAM -file "*" -match "Parameter is not used: 'UST_*"
