`verilator_config
// Package constants are shared by units, builds and documents; a build that
// leaves one unused is not a fault.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/*"
// The synchronizer chain is data inside the synchronizer and its last stage
// is the asynchronous reset of the rest of the block.
lint_off -rule SYNCASYNCNET -file "*rtl/common/ia_rst_sync.sv"
