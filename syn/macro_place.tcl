# Macro placement of bpb_top and bpd_top

# Macros go in rows across the core. Gaps between macros are twice the halo.
proc place_macro_row {names y orient} {
  set block [ord::get_db_block]
  lassign $::env(MACRO_PLACE_HALO) halo_x halo_y
  set core [$block getCoreArea]
  set dbu [$block getDbUnitsPerMicron]
  set core_left [expr {[$core xMin] / double($dbu)}]
  set core_width [expr {([$core xMax] - [$core xMin]) / double($dbu)}]

  set macros {}
  set row_width [expr {2.0 * $halo_x * ([llength $names] - 1)}]
  foreach name $names {
    set inst [$block findInst $name]
    if {$inst eq "NULL"} {
      error "macro_place.tcl: no instance $name"
    }
    lappend macros $inst
    set row_width [expr {$row_width + [[$inst getMaster] getWidth] / double($dbu)}]
  }

  # Centred row, on the site grid
  set x [expr {$core_left + 0.48 * round(($core_width - $row_width) / 2.0 / 0.48)}]
  foreach inst $macros {
    place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orient
    set x [expr {$x + [[$inst getMaster] getWidth] / double($dbu) + 2.0 * $halo_x}]
  }
}

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set row_height 3.78
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_top [expr {[$core yMax] / double($dbu)}]

switch $::env(DESIGN_NAME) {
  bpb_top {
    # The four period store banks sit in a row along the bottom of the core,
    # mirrored so that their pins face up into the core. The four job buffer
    # macros sit along the top with their pins facing down.

    # Period store
    set period_store {}
    foreach bank {0 1 2 3} {
      lappend period_store "u_rrc.g_bank\\\[$bank\\\].u_bank.u_sram"
    }
    place_macro_row $period_store $core_bottom MX

    # Job buffer
    set job_buffer {
      u_ingest.u_bank_a_low.g_macro_32.u_sram
      u_ingest.u_bank_a_high.g_macro_16.u_sram
      u_ingest.u_bank_b_low.g_macro_32.u_sram
      u_ingest.u_bank_b_high.g_macro_16.u_sram
    }
    set job_height [expr {[[[$block findInst [lindex $job_buffer 0]] getMaster] getHeight] / double($dbu)}]
    set job_y [expr {$core_bottom + $row_height * floor(($core_top - $job_height - $core_bottom) / $row_height)}]
    place_macro_row $job_buffer $job_y R0
  }
  bpd_top {
    # Both CCE buffers sit in one row along the bottom of the core, mirrored
    # so that their pins face up into the core. Each buffer keeps its three
    # macros together, with the wide ones in the middle of the row.
    set cce_buffers {}
    foreach {buffer macros} {0 {u_narrow_upper u_narrow_lower u_wide} 1 {u_wide u_narrow_lower u_narrow_upper}} {
      foreach macro $macros {
        lappend cce_buffers "u_ingest.g_buf\\\[$buffer\\\].u_ram.$macro"
      }
    }
    place_macro_row $cce_buffers $core_bottom MX
  }
  default {
    error "macro_place.tcl: no macro placement for $::env(DESIGN_NAME)"
  }
}
