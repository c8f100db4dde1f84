# Landing registers next to their macros, after global placement
#
# An SRAM output arrives late in the cycle (up to 9.05 ns at the slow corner),
# so a register it drives directly has no time left for wire, and global
# placement puts such a register wherever its other nets pull it. We move it,
# with its capture enable mux and any buffers that timing-driven placement
# left in front of it, just outside the macro edge nearest its pin, or outside
# the macro's halo where the flow has one, and the detailed placement that
# follows puts it on the nearest free site. Outputs that reach a register
# through other logic are only counted. syn/place.tcl sources this file, and
# make pnr does through POST_GLOBAL_PLACE_TCL.

# The register that a mux drives alone, as a capture enable does
proc al_land_enable_mux {mux registers} {
  foreach output [$mux getITerms] {
    if {![$output isOutputSignal] || [$output getNet] eq "NULL"} {
      continue
    }
    set sinks {}
    foreach sink [[$output getNet] getITerms] {
      if {[$sink isInputSignal]} {
        lappend sinks $sink
      }
    }
    if {[llength $sinks] != 1} {
      return ""
    }
    set sink [lindex $sinks 0]
    set inst [$sink getInst]
    if {[[$sink getMTerm] getName] eq "D" && ![$inst isFixed] && [dict exists $registers [$inst getName]]} {
      return $inst
    }
  }
  return ""
}

# Registers at a D pin of the net, alone or behind a capture enable mux, and
# the buffers in front of them
proc al_land_cells {net registers depth} {
  set cells {}
  foreach sink [$net getITerms] {
    if {![$sink isInputSignal]} {
      continue
    }
    set inst [$sink getInst]
    set master [$inst getMaster]
    if {[$master isBlock] || [$inst isFixed]} {
      continue
    }
    set pin [[$sink getMTerm] getName]
    if {$pin eq "D" && [dict exists $registers [$inst getName]]} {
      lappend cells $inst
    } elseif {[string match sg13g2_mux2_* [$master getName]] && ($pin eq "A0" || $pin eq "A1")} {
      set register [al_land_enable_mux $inst $registers]
      if {$register ne ""} {
        lappend cells $inst $register
      }
    } elseif {$depth > 0 && [string match sg13g2_buf_* [$master getName]]} {
      foreach output [$inst getITerms] {
        if {[$output isOutputSignal] && [$output getNet] ne "NULL"} {
          set behind [al_land_cells [$output getNet] $registers [expr {$depth - 1}]]
          if {[llength $behind] > 0} {
            lappend cells $inst {*}$behind
          }
        }
      }
    }
  }
  return $cells
}

proc al_land_registers {} {
  set block [ord::get_db_block]
  set dbu [$block getDbUnitsPerMicron]
  set gap [expr {round(1.0 * $dbu)}]
  set core [$block getCoreArea]
  set registers [dict create]
  foreach cell [all_registers -cells] {
    dict set registers [[sta::sta_to_db_inst $cell] getName] 1
  }
  set macros 0
  set moved 0
  set through_logic 0
  foreach inst [$block getInsts] {
    if {![[$inst getMaster] isBlock]} {
      continue
    }
    incr macros
    set box [$inst getBBox]
    set x_min [$box xMin]
    set y_min [$box yMin]
    set x_max [$box xMax]
    set y_max [$box yMax]

    # The macro's halo, where the flow keeps a placement blockage, stays
    # free for the pin wires
    lassign [list $x_min $y_min $x_max $y_max] outer_left outer_bottom outer_right outer_top
    foreach blockage [$block getBlockages] {
      set halo [$blockage getBBox]
      if {[$halo xMin] <= $x_min && [$halo yMin] <= $y_min && [$halo xMax] >= $x_max && [$halo yMax] >= $y_max} {
        lassign [list [$halo xMin] [$halo yMin] [$halo xMax] [$halo yMax]] outer_left outer_bottom outer_right outer_top
      }
    }
    foreach iterm [$inst getITerms] {
      if {![$iterm isOutputSignal] || [$iterm getNet] eq "NULL"} {
        continue
      }
      set cells [al_land_cells [$iterm getNet] $registers 4]
      if {[llength $cells] == 0} {
        incr through_logic
        continue
      }

      # The macro edge nearest the pin
      set pin_box [$iterm getBBox]
      set pin_x [expr {([$pin_box xMin] + [$pin_box xMax]) / 2}]
      set pin_y [expr {([$pin_box yMin] + [$pin_box yMax]) / 2}]
      set edges [list \
        [list [expr {$pin_x - $x_min}] left] \
        [list [expr {$x_max - $pin_x}] right] \
        [list [expr {$pin_y - $y_min}] bottom] \
        [list [expr {$y_max - $pin_y}] top]]
      set side [lindex [lsort -integer -index 0 $edges] 0 1]

      foreach cell $cells {
        set master [$cell getMaster]
        set width [$master getWidth]
        set height [$master getHeight]
        switch $side {
          left {
            set left [expr {$outer_left - $gap - $width}]
            set bottom [expr {$pin_y - $height / 2}]
          }
          right {
            set left [expr {$outer_right + $gap}]
            set bottom [expr {$pin_y - $height / 2}]
          }
          bottom {
            set left [expr {$pin_x - $width / 2}]
            set bottom [expr {$outer_bottom - $gap - $height}]
          }
          top {
            set left [expr {$pin_x - $width / 2}]
            set bottom [expr {$outer_top + $gap}]
          }
        }

        # Kept inside the core, where the legalizer has rows
        set left [expr {max([$core xMin], min($left, [$core xMax] - $width))}]
        set bottom [expr {max([$core yMin], min($bottom, [$core yMax] - $height))}]
        $cell setLocation $left $bottom
        $cell setPlacementStatus PLACED
        incr moved
      }
    }
  }
  puts "landing registers: $moved cells moved next to $macros macros,\
    $through_logic macro outputs without a register on the pin"
}

al_land_registers
