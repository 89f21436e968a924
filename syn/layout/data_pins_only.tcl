# ============================================================================
# data_pins_only.tcl : times data pins alone before placement
# ============================================================================

set ::sta_recovery_removal_checks_enabled 0
