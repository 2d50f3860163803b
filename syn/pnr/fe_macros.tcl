# FRONT END MACROS
# Each client port gets a tile of its own in a column beside the pin edge,
# port 0 at the bottom. A tile holds the four reorder banks of its port in
# a row, as two mirrored pairs whose pin edges face a street between them.
# The two check-bit macros of each bank sit above it on the side of its
# pins, and the read burst queue sits beside the check bits of the last
# bank, turned so that its pins face the strip beside the die edge. The
# macro placer places the slice's macros afterwards in its fence.
#
# Packed by the macro placer, the banks of several ports shared their
# passages, and the ports' write data crossed them on the way to the
# crossbar, which global routing could not clear. The column leaves 45 um
# below the first tile and 55 um above the last, because the pins of the
# bottom and top edges feed the crossbar from there.

set column_x      600.0  ;# left edge of the tiles
set street        22.0   ;# between the pin edges of a pair
set back_gap      6.0    ;# between backs, and between check-bit macros
set stack_gap     2.0    ;# between a bank and its check bits
set first_tile_y  45.0
set tile_pitch    87.8
set banks         4

set block [ord::get_db_block]

proc macro_width {inst} {
  return [expr {[[$inst getMaster] getWidth] / double([[ord::get_db_block] getDefUnits])}]
}

proc macro_height {inst} {
  return [expr {[[$inst getMaster] getHeight] / double([[ord::get_db_block] getDefUnits])}]
}

# Pins are on the left edge in R0 and on the right edge in MY.
proc place_tile_macro {inst x y pins_right} {
  set orientation [expr {$pins_right ? "MY" : "R0"}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation
}

# FIND THE MACROS
# A kept module's instance name ends in a slash, a flattened one in a dot.
set rob_pattern {^u_fe/gen_port\\\[(\d+)\\\][./]u_port[./]u_rd[./]u_rob[./]gen_bank\\\[(\d+)\\\]\.u_ram\.gen_macro\\\[(\d+)\\\]}
set bursts_pattern {^u_fe/gen_port\\\[(\d+)\\\][./]u_port[./]u_rd[./]u_bursts\.gen_macro\\\[0\\\]}
array set macro {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set name [$inst getName]
  if {[regexp $rob_pattern $name -> port bank part]} {
    set macro(rob,$port,$bank,$part) $inst
  } elseif {[regexp $bursts_pattern $name -> port]} {
    set macro(bursts,$port) $inst
  } elseif {[string match u_fe/* $name]} {
    error "front end macro $name has no place in the tiles"
  }
}

set ports 0
while {[info exists macro(rob,$ports,0,0)]} {
  incr ports
}
if {$ports == 0} {
  error "no reorder bank macros of the front end found"
}

# TILES
for {set port 0} {$port < $ports} {incr port} {
  set y [expr {$first_tile_y + $port * $tile_pitch}]
  set x $column_x
  for {set bank 0} {$bank < $banks} {incr bank} {
    if {![info exists macro(rob,$port,$bank,0)]} {
      error "reorder bank $bank of port $port not found"
    }
    set data $macro(rob,$port,$bank,0)
    set data_width [macro_width $data]
    set pins_right [expr {$bank % 2 == 0}]
    place_tile_macro $data $x $y $pins_right

    # Check bits
    set check_y [expr {$y + [macro_height $data] + $stack_gap}]
    set check_x [expr {$pins_right ? $x + $data_width : $x}]
    for {set part 1} {[info exists macro(rob,$port,$bank,$part)]} {incr part} {
      set check $macro(rob,$port,$bank,$part)
      set check_width [macro_width $check]
      if {$pins_right} {
        set check_x [expr {$check_x - $check_width}]
        place_tile_macro $check $check_x $check_y 1
        set check_x [expr {$check_x - $back_gap}]
      } else {
        place_tile_macro $check $check_x $check_y 0
        set check_x [expr {$check_x + $check_width + $back_gap}]
      }
    }

    # Read burst queue
    if {$bank == $banks - 1} {
      if {![info exists macro(bursts,$port)]} {
        error "read burst queue of port $port not found"
      }
      set bursts $macro(bursts,$port)
      place_tile_macro $bursts [expr {$x + $data_width - [macro_width $bursts]}] $check_y 1
    }

    set x [expr {$x + $data_width + ($pins_right ? $street : $back_gap)}]
  }
}
