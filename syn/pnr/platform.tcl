# Every step of the flow: the platform's own settings, and timing through clear pins
source $::env(PLATFORM_DIR)/liberty_suppressions.tcl
set ::sta_preset_clear_arcs_enabled 1
