`verilator_config
// =============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================

// Shared constants serve units that some builds leave out.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/fzo_pkg.sv"

// The last stage of a reset synchronizer drives the asynchronous resets of
// its domain by design.
lint_off -rule SYNCASYNCNET -file "*rtl/common/fzo_rst_sync.sv"

