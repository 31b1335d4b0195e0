set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_right [expr {[$core xMax] / double($dbu)}]
set core_top [expr {[$core yMax] / double($dbu)}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# SPACING (um)
set fmul_channel 38.88  ;# hbv_fmul's right edge to the operand store: lane muxes and registers
set pair_channel 12.96  ;# between the pin edges of two stacks, with rows for their registers
set back_gap 0.864      ;# between the backs of two stacks
set block_gap 17.28     ;# between the operand store and the pair store, and between tiers

# Macros snap to 0.432 um across (site and M5 pitch) and 0.048 um up (M4 pitch), so that their
# pins lie on the tracks and a stack of register files has no gaps.
proc snap {value step} {
  return [expr {round(ceil($value / $step - 1e-6) * $step * 1000) / 1000.0}]
}

# Every macro is left FIRM, so the flow's macro placer, which runs after this script, finds
# nothing to place.
proc place_at {inst x y orientation} {
  global dbu
  $inst setPlacementStatus PLACED
  $inst setOrient $orientation
  $inst setLocation [expr {round([snap $x 0.432] * $dbu)}] [expr {round([snap $y 0.048] * $dbu)}]
  $inst setPlacementStatus FIRM
}

proc box_of {inst} {
  global dbu
  set box [$inst getBBox]
  return [list [expr {[$box xMin] / double($dbu)}] [expr {[$box yMin] / double($dbu)}] \
    [expr {[$box xMax] / double($dbu)}] [expr {[$box yMax] / double($dbu)}]]
}

# FIELD UNIT
# In the lower left corner, unturned: its pins lie on its right and top edges
set fmul [$block findInst u_fmul]
if {$fmul eq "NULL"} {
  utl::error FLW 901 "macro placement: no instance u_fmul"
}
place_at $fmul [expr {$core_left + $halo_x}] [expr {$core_bottom + $halo_y}] R0
lassign [box_of $fmul] fmul_left fmul_bottom fmul_right fmul_top

# MEMORIES BY INSTANCE NAME
# A memory is one hbv_ram_1r1w, named by the path above g_macro, with its macros in row order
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
  set found [lsearch -all -inline -regexp [dict keys $memories] $pattern]
  if {[llength $found] != 1} {
    utl::error FLW 903 "macro placement: [llength $found] memories match $pattern"
  }
  set macros [dict get $memories [lindex $found 0]]
  dict unset memories [lindex $found 0]
  return $macros
}

# STACKS
# A register file has every signal pin on its left edge (M4). Its macros are stacked upward,
# and two stacks face each other across a channel: the left one turned (MY) so that its pins
# face right. The next pair stands back to back with it. The stacks of a pair share their
# write data, which the channel's registers drive, and the router leaves the channel on M5
# to M7 over the macros. Returns the x past the pairs.
proc place_pairs {pairs x y} {
  global pair_channel back_gap
  foreach pair $pairs {
    lassign $pair left right
    set top $y
    foreach inst $left {
      place_at $inst $x $top MY
      lassign [box_of $inst] - - left_edge top
    }
    set x [expr {$left_edge + $pair_channel}]
    set right_edge $x
    set top $y
    foreach inst $right {
      place_at $inst $x $top R0
      lassign [box_of $inst] - - right_edge top
    }
    set x [expr {$right_edge + $back_gap}]
  }
  return [expr {$x - $back_gap}]
}

# OPERAND STORE
# Right of hbv_fmul, facing its lane inputs and write-backs, in two tiers. Each bank's multiply
# copy faces its linear copy, so that one register of the bank's write reaches both. The
# constant table's two ports face each other, and the load buffer stands alone.
set banks {}
foreach bank {0 1 2 3} {
  lappend banks [list [take_memory "^u_orf\\.g_bank\\\[$bank\\\]\\.u_mul_copy$"] \
    [take_memory "^u_orf\\.g_bank\\\[$bank\\\]\\.u_lin_copy$"]]
}
set constants [list [take_memory {^u_orf\.u_const\.g_port\[0\]\.}] \
  [take_memory {^u_orf\.u_const\.g_port\[1\]\.}]]
set load_buffer [list [take_memory {^u_orf\.u_lb\.}] {}]

set lower_tier [lrange $banks 0 2]
set upper_tier [list [lindex $banks 3] $constants $load_buffer]
set x [expr {$fmul_right + $halo_x + $fmul_channel}]
set y [expr {$core_bottom + $halo_y}]
set operand_right [place_pairs $lower_tier $x $y]
foreach inst [lindex $lower_tier 0 0] {
  lassign [box_of $inst] - - - lower_top
}
set operand_right [expr {max($operand_right, [place_pairs $upper_tier $x \
  [expr {$lower_top + $block_gap}]])}]

# PAIR STORE
# Beyond the operand store, one stack for each 64-bit column, from the bottom of the core up.
# The store may be one memory of six macro columns or one memory for each column. Either way
# a stack takes one column's write data and gives one column's read data, and columns 0 and 1,
# 2 and 3, 4 and 5 face each other.
set columns [dict create]
foreach memory [lsort -dictionary [lsearch -all -inline -regexp [dict keys $memories] {^u_orf\.g_pair\.}]] {
  foreach inst [dict get $memories $memory] {
    set name [string map {\\ {}} [$inst getName]]
    if {![regexp {^u_orf\.g_pair\..*g_column\[(\d+)\]\.u_data\.} $name -> column]} {
      regexp {g_column\[(\d+)\]\.u_macro$} $name -> column
    }
    dict lappend columns $column $inst
  }
  dict unset memories $memory
}
if {[dict size $columns] == 0} {
  utl::error FLW 903 "macro placement: no pair store"
}
set column_stacks {}
foreach column [lsort -integer [dict keys $columns]] {
  lappend column_stacks [dict get $columns $column]
}
set pair_pairs {}
for {set i 0} {$i < [llength $column_stacks]} {incr i 2} {
  lappend pair_pairs [list [lindex $column_stacks $i] [lindex $column_stacks [expr {$i + 1}]]]
}
set pair_right [place_pairs $pair_pairs [expr {$operand_right + $block_gap}] \
  [expr {$core_bottom + $halo_y}]]

# OTHER REGISTER FILES
# The host side's memories, in pairs of single macros under the top edge of the core, right-aligned
set others {}
foreach memory [lsort -dictionary [dict keys $memories]] {
  foreach inst [dict get $memories $memory] {
    lappend others $inst
  }
}
if {[llength $others] > 0} {
  set singles {}
  for {set i 0} {$i < [llength $others]} {incr i 2} {
    lappend singles [list [list [lindex $others $i]] [lrange $others [expr {$i + 1}] [expr {$i + 1}]]]
  }
  set y [expr {$core_top - $halo_y - 36.0}]
  set width [expr {[place_pairs $singles $core_left $y] - $core_left}]
  place_pairs $singles [expr {$core_right - $halo_x - $width - 0.432}] $y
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

puts [format "Macro placement: hbv_fmul to (%.1f, %.1f), operand store to x %.1f, pair store to\
  x %.1f, %d other register files" $fmul_right $fmul_top $operand_right $pair_right \
  [llength $others]]
