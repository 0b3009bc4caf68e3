# Eight columns of banks, each a mirrored macro and an unmirrored one whose
# pins face the channel between them, where their registers are placed.
# Column k holds sub-bank k/2 of half k%2, block 0 below the middle channel
# and block 1 above it.
set macro_width 20.33
set macro_height 166.6
set channel 20.0
set back_gap 4.0
set stack_gap 4.0
set middle 40.0
set left 4.0
set bottom 4.0

set pitch [expr {2 * $macro_width + $channel + $back_gap}]
set rows [list $bottom \
  [expr {$bottom + $macro_height + $stack_gap}] \
  [expr {$bottom + 2 * $macro_height + $stack_gap + $middle}] \
  [expr {$bottom + 3 * $macro_height + 2 * $stack_gap + $middle}]]

set placed 0
foreach inst [[ord::get_db_block] getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {![regexp {g_half\\?\[(\d)\\?\]\.g_block\\?\[(\d)\\?\]\.g_sub\\?\[(\d)\\?\]\.g_bank\\?\[(\d)\\?\]} \
      $name -> half block sub stream]} {
    error "spectrum store floorplan: no place for macro $name"
  }
  set column [expr {2 * $sub + $half}]
  set row [expr {2 * $block + $stream / 2}]
  set x [expr {$left + $column * $pitch}]
  set orientation MY
  if {$stream % 2} {
    set x [expr {$x + $macro_width + $channel}]
    set orientation R0
  }
  place_macro -macro_name $name -location [list $x [lindex $rows $row]] -orientation $orientation
  incr placed
}
if {$placed != 64} {
  error "spectrum store floorplan: $placed macros placed, 64 expected"
}
