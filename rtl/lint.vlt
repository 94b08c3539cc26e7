`verilator_config
// the shared include files are read by every module, which uses only some of their constants
lint_off -rule UNUSEDPARAM -file "*rtl/include/*"
lint_off -rule UNUSEDPARAM -file "*rtl/build/*"
