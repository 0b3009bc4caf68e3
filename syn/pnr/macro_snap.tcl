source [file join [file dirname [info script]] macro_pins.tcl]

snap_macros_to_tracks
if {[info exists ::env(MACRO_PIN_VIA_BLOCK)] && $::env(MACRO_PIN_VIA_BLOCK) ne ""} {
  block_pin_vias $::env(MACRO_PIN_VIA_BLOCK)
}
