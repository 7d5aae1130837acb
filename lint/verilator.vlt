`verilator_config

// simulation models of the PDK's memory macros, which are replaced by the macros in synthesis
lint_off -file "*rtl/macros/*"

// the package holds the definitions of every unit, so one unit uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/lme_pkg.sv"
