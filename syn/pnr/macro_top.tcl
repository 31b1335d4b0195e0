set block [ord::get_db_block]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_right [expr {[$core xMax] / double($dbu)}]
set core_top [expr {[$core yMax] / double($dbu)}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# SPACING (um)
set right_channel 64.8  ;# hbv_fmul's right edge to the operand store: lane muxes and registers
set top_channel 43.2    ;# hbv_fmul's top edge to the pair store
set pin_gap 6.48        ;# between the pin edges of two macros
set back_gap 0.864      ;# between the backs of two macros
set group_gap 8.64      ;# between two memories in a line
set line_gap 30.24      ;# between two lines: registers and muxes of both
set operand_gap 34.56   ;# between two lines of the operand store

# Macros snap to 0.432 um across (site and M5 pitch) and 2.16 um up (row and M4 pitch), so that
# their pins lie on the tracks.
proc snap {value step} {
  return [expr {round(ceil($value / $step - 1e-6) * $step * 1000) / 1000.0}]
}

# Every macro is left FIRM, so the flow's macro placer, which runs after this script, finds
# nothing to place. An unturned register file moves 0.032 um right of the grid, so that its
# pins lie between two M5 tracks, as those of a turned one (MY) do. With a pin on a track the
# router drops a via onto it, whose M4 reaches the power strips that start 0.048 um inside the
# macro. 25,027 of 25,086 routing violations at the register files were at unturned ones.
proc place_at {inst x y orientation} {
  global dbu
  set x [snap $x 0.432]
  if {$orientation eq "R0" && [[$inst getMaster] getName] eq "fakeregfile_128x64"} {
    set x [expr {$x + 0.032}]
  }
  $inst setPlacementStatus PLACED
  $inst setOrient $orientation
  $inst setLocation [expr {round($x * $dbu)}] [expr {round([snap $y 2.16] * $dbu)}]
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
# A memory is one hbv_ram_1r1w, named by the path above g_macro, with its macros in row and
# column order. The database keeps the netlist's escapes before brackets, and a netlist of
# units joined together gives names such as u_orf/g_bank[0].u_mul_copy...
proc plain_name {inst} {
  return [string map {\\ {} / .} [$inst getName]]
}

proc macro_key {name} {
  regexp {g_row\[(\d+)\]\.g_column\[(\d+)\]} $name -> row column
  return [format "%04d %04d" $row $column]
}

set memories [dict create]
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock] || $inst eq $fmul} {
    continue
  }
  set name [plain_name $inst]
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

# LINES
# A line is a list of groups of macros, placed left to right from x at height y. A register
# file has every signal pin on its left edge (M4), so the macros stand in pairs that face each
# other across a pin gap (MY, then R0), and the pairs stand back to back. The gap is too
# narrow for rows (tapcell keeps MACRO_ROWS_HALO_X clear beside a macro), and the router
# leaves it upward or downward on M3, M5 and M7 into the channels between lines, where the
# horizontal layers are free. Returns the x past the last macro.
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
      if {$index % 2 == 0} {
        if {$index > 0} {
          set x [expr {$x + $back_gap}]
        }
        place_at $inst $x $y MY
        set x [expr {[lindex [box_of $inst] 2] + $pin_gap}]
      } else {
        place_at $inst $x $y R0
        set x [lindex [box_of $inst] 2]
      }
      incr index
    }
  }
  return $x
}

proc line_width {groups} {
  global pin_gap back_gap group_gap
  set width [expr {-$group_gap}]
  foreach group $groups {
    set count [llength $group]
    set width [expr {$width + $group_gap + $count * 8.4 + (($count + 1) / 2) * ($pin_gap + 0.432) \
      + (($count - 1) / 2) * ($back_gap + 0.432)}]
  }
  return $width
}

# Lines stacked upward from y with a channel between each two. Returns the top of the last.
proc place_lines {lines x y gap} {
  foreach line $lines {
    place_line $line $x $y
    set top $y
    foreach group $line {
      foreach inst $group {
        set top [expr {max($top, [lindex [box_of $inst] 3])}]
      }
    }
    set y [expr {$top + $gap}]
  }
  return $top
}

# OPERAND STORE
# Right of hbv_fmul, which takes its operands and gives its write-backs on its right edge. The
# multiply copy of each bank lies under its linear copy, so that one register of the bank's
# write, in the channel between them, reaches both. The constant table's two ports follow the
# same split, and the load buffer ends the third line.
set mul_copies {}
set lin_copies {}
foreach bank {0 1 2 3} {
  lappend mul_copies [take_memory "^u_orf\\.g_bank\\\[$bank\\\]\\.u_mul_copy$"]
  lappend lin_copies [take_memory "^u_orf\\.g_bank\\\[$bank\\\]\\.u_lin_copy$"]
}
set const_mul [take_memory {^u_orf\.u_const\.g_port\[0\]\.}]
set const_lin [take_memory {^u_orf\.u_const\.g_port\[1\]\.}]
set load_buffer [take_memory {^u_orf\.u_lb\.}]
set operand_lines [list [lrange $mul_copies 0 2] [lrange $lin_copies 0 2] \
  [list [lindex $mul_copies 3] $const_mul $load_buffer] [list [lindex $lin_copies 3] $const_lin]]

# The lines are centred on the mean height of hbv_fmul's signal pins on its right edge, not on
# the edge itself. Its pins lie in the lower half of that edge, and with the lines centred on the
# edge the buses ran up beside it and into the channel over the first line, where detailed
# routing left 337 violations and open nets.
set pin_sum 0.0
set pin_count 0
foreach iterm [$fmul getITerms] {
  if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
    continue
  }
  set box [$iterm getBBox]
  if {[$box xMax] / double($dbu) >= $fmul_right - 1.0} {
    set pin_sum [expr {$pin_sum + ([$box yMin] + [$box yMax]) / (2.0 * $dbu)}]
    incr pin_count
  }
}
if {$pin_count == 0} {
  utl::error FLW 907 "macro placement: hbv_fmul has no signal pins on its right edge"
}
set operand_height [expr {4 * 33.6 + 3 * $operand_gap}]
set x [expr {$fmul_right + $halo_x + $right_channel}]
set y [expr {min(max($pin_sum / $pin_count - $operand_height / 2, $core_bottom + $halo_y), \
  $fmul_top - $operand_height)}]
set operand_top [place_lines $operand_lines $x $y $operand_gap]
set operand_right [expr {$x + [line_width [lindex $operand_lines 0]]}]

# PAIR STORE
# Above hbv_fmul, two 64-bit columns to a line, right-aligned toward the corner where the linear
# lane's inputs and the store output lie. The store may be one memory of six macro columns or
# one memory for each column. Either way each group of a line takes one column's write data
# and gives one column's read data.
set columns [dict create]
foreach memory [lsort -dictionary [lsearch -all -inline -regexp [dict keys $memories] {^u_orf\.g_pair\.}]] {
  foreach inst [dict get $memories $memory] {
    set name [plain_name $inst]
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
set pair_lines {}
set line {}
foreach column [lsort -integer [dict keys $columns]] {
  lappend line [dict get $columns $column]
  if {[llength $line] == 2} {
    lappend pair_lines $line
    set line {}
  }
}
if {[llength $line] > 0} {
  lappend pair_lines $line
}
set pair_width [line_width [lindex $pair_lines 0]]
set x [expr {max($core_left, $fmul_right - $pair_width)}]
set pair_top [place_lines $pair_lines $x [expr {$fmul_top + $halo_y + $top_channel}] $line_gap]

# OTHER REGISTER FILES
# The host side's memories, in one line under the top edge of the core, right-aligned, near
# the ports
set others {}
foreach memory [lsort -dictionary [dict keys $memories]] {
  lappend others [dict get $memories $memory]
}
if {[llength $others] > 0} {
  set y [expr {$core_top - $halo_y - 36.0}]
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

puts [format "Macro placement: hbv_fmul to (%.1f, %.1f), operand store to (%.1f, %.1f), pair\
  store to y %.1f, %d other memories" $fmul_right $fmul_top $operand_right $operand_top \
  $pair_top [llength $others]]
