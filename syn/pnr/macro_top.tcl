set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_right [expr {[$core xMax] / double($dbu)}]
set core_top [expr {[$core yMax] / double($dbu)}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# SPACING (um)
set pin_gap 4.32        ;# between the pin edges of a pair
set back_gap 0.864      ;# between the backs of two pairs
set group_gap 8.64      ;# between two memories in a line
set line_gap 17.28      ;# between two lines, a channel with rows for their registers and muxes
set fmul_channel 30.24  ;# between hbv_fmul's pin edges and the first macros

# Macros snap to 0.432 um across (site and M5 pitch) and 2.16 um up (row and M4 pitch), so that
# their pins lie on the tracks.
proc snap {value step} {
  return [expr {round(ceil($value / $step - 1e-6) * $step * 1000) / 1000.0}]
}

proc macro_size {inst} {
  global dbu
  set master [$inst getMaster]
  return [list [expr {[$master getWidth] / double($dbu)}] [expr {[$master getHeight] / double($dbu)}]]
}

# Every macro is left FIRM, so the flow's macro placer, which runs after this script, finds
# nothing to place.
proc place_at {inst x y orientation} {
  global dbu
  $inst setPlacementStatus PLACED
  $inst setOrient $orientation
  $inst setLocation [expr {round([snap $x 0.432] * $dbu)}] [expr {round([snap $y 2.16] * $dbu)}]
  $inst setPlacementStatus FIRM
}

# FIELD UNIT
set fmul [$block findInst u_fmul]
if {$fmul eq "NULL"} {
  utl::error FLW 901 "macro placement: no instance u_fmul"
}
place_at $fmul [expr {$core_left + $halo_x}] [expr {$core_bottom + $halo_y}] R0
set fmul_box [$fmul getBBox]
set fmul_right [expr {[$fmul_box xMax] / double($dbu)}]
set fmul_top [expr {[$fmul_box yMax] / double($dbu)}]

# MEMORIES BY INSTANCE NAME
# A memory is one hbv_ram_1r1w, named by the path above g_macro. Its macros are sorted by
# row and column.
proc macro_key {name} {
  regexp {g_row\[(\d+)\]\.g_column\[(\d+)\]} $name -> row column
  return [format "%04d %04d" $row $column]
}

set memories [dict create]
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock] || $inst eq $fmul} {
    continue
  }
  # The database keeps the netlist's escapes before brackets
  set name [string map {\\ {}} [$inst getName]]
  if {![regexp {^(.*)\.g_macro\.g_row\[\d+\]\.g_column\[\d+\]\.u_macro$} $name -> memory]} {
    utl::error FLW 902 "macro placement: $name is not a register file of hbv_ram_1r1w"
  }
  dict lappend memories $memory [list [macro_key $name] $inst]
}
foreach memory [dict keys $memories] {
  set sorted {}
  foreach entry [lsort -index 0 [dict get $memories $memory]] {
    lappend sorted [lindex $entry 1]
  }
  dict set memories $memory $sorted
}

proc take_memory {pattern} {
  global memories
  set found [lsort -dictionary [lsearch -all -inline -regexp [dict keys $memories] $pattern]]
  if {[llength $found] == 0} {
    utl::error FLW 903 "macro placement: no memory matches $pattern"
  }
  set macros {}
  foreach memory $found {
    lappend macros [dict get $memories $memory]
    dict unset memories $memory
  }
  return $macros
}

# LINES
# A line is a list of groups, each a list of macros, placed left to right from x at height y.
# A register file has every signal pin on its left edge (M4), so the macros of a group stand in
# pairs that face each other across a pin gap (MY, then R0), and the pairs stand back to back.
# The gap is too narrow for rows (tapcell keeps MACRO_ROWS_HALO_X clear beside a macro), so it
# is left to the router, which climbs out of it to M5 to M7 over the macros.
proc place_line {groups x y} {
  global pin_gap back_gap group_gap
  set first_group 1
  foreach group $groups {
    if {!$first_group} {
      set x [expr {$x + $group_gap}]
    }
    set first_group 0
    set index 0
    foreach inst $group {
      lassign [macro_size $inst] width height
      if {$index % 2 == 0} {
        if {$index > 0} {
          set x [expr {$x + $back_gap}]
        }
        place_at $inst $x $y MY
        set x [expr {[[$inst getBBox] xMax] / double($::dbu) + $pin_gap}]
      } else {
        place_at $inst $x $y R0
        set x [expr {[[$inst getBBox] xMax] / double($::dbu)}]
      }
      incr index
    }
  }
  return $x
}

proc line_height {groups} {
  set height 0
  foreach group $groups {
    foreach inst $group {
      set height [expr {max($height, [lindex [macro_size $inst] 1])}]
    }
  }
  return $height
}

# OPERAND STORE
# Above hbv_fmul. The copy read by the multiply lane of each bank lies under the copy read by
# the linear and Legendre lanes, so that the write of a bank reaches both from the channel
# between the two lines. The constant table's ports follow the same split, and the load buffer
# ends the upper line.
set mul_line {}
set lin_line {}
foreach bank {0 1 2 3} {
  lappend mul_line [lindex [take_memory "^u_orf\\.g_bank\\\[$bank\\\]\\.u_mul_copy$"] 0]
  lappend lin_line [lindex [take_memory "^u_orf\\.g_bank\\\[$bank\\\]\\.u_lin_copy$"] 0]
}
lappend mul_line [lindex [take_memory {^u_orf\.u_const\.g_port\[0\]\.}] 0]
lappend lin_line [lindex [take_memory {^u_orf\.u_const\.g_port\[1\]\.}] 0]
lappend lin_line [lindex [take_memory {^u_orf\.u_lb\.}] 0]

set y [expr {$fmul_top + $halo_y + $fmul_channel}]
place_line $mul_line $core_left $y
set y [expr {$y + [line_height $mul_line] + $line_gap}]
set operand_right [place_line $lin_line $core_left $y]
set operand_top [expr {$y + [line_height $lin_line]}]

# PAIR STORE
# Right of hbv_fmul, one line for each column of the memory, from the bottom of the core up.
# A column holds the same 64 bits of every row, so each line takes one column's write data
# and gives one column's read data.
set pair [lindex [take_memory {^u_orf\.g_pair\.u_pair\.}] 0]
set columns [dict create]
foreach inst $pair {
  regexp {g_column\\?\[(\d+)\\?\]} [$inst getName] -> column
  dict lappend columns $column $inst
}
set x [expr {$fmul_right + $halo_x + $fmul_channel}]
set y [expr {$core_bottom + $halo_y}]
set pair_right $x
foreach column [lsort -integer [dict keys $columns]] {
  set line [list [dict get $columns $column]]
  set pair_right [expr {max($pair_right, [place_line $line $x $y])}]
  set y [expr {$y + [line_height $line] + $line_gap}]
}
set pair_top [expr {$y - $line_gap}]

# OTHER REGISTER FILES
# The host side's memories, in one line under the top edge of the core, right-aligned, where
# their units are placed near the ports.
set others {}
foreach memory [lsort -dictionary [dict keys $memories]] {
  lappend others [dict get $memories $memory]
}
if {[llength $others] > 0} {
  set y [expr {$core_top - $halo_y - [line_height $others] - 2.16}]
  set width [expr {[place_line $others $core_left $y] - $core_left}]
  place_line $others [expr {$core_right - $halo_x - $width - 0.432}] $y
}

# CHECKS
# Every macro placed, inside the core and clear of every other
set boxes {}
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  if {![$inst isFixed]} {
    utl::error FLW 904 "macro placement: [$inst getName] was not placed"
  }
  set box [$inst getBBox]
  if {[$box xMin] < [$core xMin] || [$box yMin] < [$core yMin] || [$box xMax] > [$core xMax]
      || [$box yMax] > [$core yMax]} {
    utl::error FLW 905 "macro placement: [$inst getName] lies outside the core"
  }
  lappend boxes [list [$box xMin] [$box yMin] [$box xMax] [$box yMax] [$inst getName]]
}
set boxes [lsort -integer -index 0 $boxes]
for {set i 0} {$i < [llength $boxes]} {incr i} {
  lassign [lindex $boxes $i] left bottom right top name
  for {set j [expr {$i + 1}]} {$j < [llength $boxes]} {incr j} {
    lassign [lindex $boxes $j] other_left other_bottom other_right other_top other_name
    if {$other_left >= $right} {
      break
    }
    if {$other_bottom < $top && $other_top > $bottom} {
      utl::error FLW 906 "macro placement: $name overlaps $other_name"
    }
  }
}

puts [format "Macro placement: hbv_fmul to (%.1f, %.1f), operand store to x %.1f and y %.1f,\
  pair store to x %.1f and y %.1f, %d other memories" $fmul_right $fmul_top $operand_right \
  $operand_top $pair_right $pair_top [llength $others]]
