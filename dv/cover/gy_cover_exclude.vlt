// =============================================================================
// gy_cover_exclude.vlt : coverage exclusions of the shipped RTL
// =============================================================================

`verilator_config
