`verilator_config

// Package constants and helper functions serve every unit, and each unit uses only some of them.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"

// Assertions read the asynchronous reset in their disable iff clause, which is not a synchronous use.
lint_off -rule SYNCASYNCNET

// The wrappers' macro choice matters to the synthesis view only.
lint_off -rule UNUSEDPARAM -file "*rtl/common/slc_ram_*.sv" -match "*'MACRO'*"
