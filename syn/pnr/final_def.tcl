# The flow deletes every routing obstruction before it writes 6_final.def,
# which 6_final.odb still holds. The via blockages over the macro pins are
# therefore made again on the same macros, and the DEF is written once more.
source [file join [file dirname [info script]] macro_pins.tcl]

if {[info exists ::env(MACRO_PIN_VIA_BLOCK)] && $::env(MACRO_PIN_VIA_BLOCK) ne ""} {
  block_pin_vias $::env(MACRO_PIN_VIA_BLOCK)
  write_def $::env(RESULTS_DIR)/6_final.def
}
