`verilator_config
// =============================================================================
// waivers.vlt : Verilator lint waivers, each with its reason
// =============================================================================

// Shared constants serve units that some builds leave out.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/fzo_pkg.sv"

// The last stage of a reset synchronizer drives the asynchronous resets of
// its domain by design.
lint_off -rule SYNCASYNCNET -file "*rtl/common/fzo_rst_sync.sv"

// The transmit unit's busy toward the elastic store equals its init_busy_o,
// which already reaches the store through the core-busy OR at the top.
lint_off -rule PINCONNECTEMPTY -file "*rtl/top/fzo_top.sv" -match "*tx_es_busy_o*"
