# Supply grid of a unit that holds laid-out units as blocks: the platform's
# grid for cells and register-file macros, with straps one layer above the
# supply pins of each block. A block with pins on M5 is reached from M6 straps
# and one with pins on M6 from M7 straps. The top layer of straps is the
# unit's own pin layer, for the unit that holds it in turn.
add_global_connection -net VDD -inst_pattern .* -pin_pattern {^VDD$} -power
add_global_connection -net VSS -inst_pattern .* -pin_pattern {^VSS$} -ground
global_connect
set_voltage_domain -name CORE -power VDD -ground VSS

# MACROS AND BLOCKS
set register_files {}
set blocks {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  if {[string match fakeregfile_* [$master getName]]} {
    lappend register_files [$master getName]
    continue
  }
  set pin_layer ""
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "POWER"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if {$layer ne "NULL" && ($pin_layer eq ""
            || [$layer getRoutingLevel] > [$pin_layer getRoutingLevel])} {
          set pin_layer $layer
        }
      }
    }
  }
  if {$pin_layer eq "" || [$pin_layer getName] ni {M5 M6}} {
    error "pdn_blocks.tcl: the supply pins of [$master getName] are not on M5 or M6"
  }
  dict lappend blocks [$pin_layer getName] [$master getName]
}
set top_layer [expr {[dict exists $blocks M6] ? "M7" : "M6"}]

# CELLS
define_pdn_grid -name core -voltage_domains CORE -pins $top_layer
add_pdn_stripe -grid core -layer M1 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid core -layer M2 -width 0.018 -pitch 0.54 -offset 0 -followpins
add_pdn_stripe -grid core -layer M5 -width 0.12 -spacing 0.072 -pitch 5.4 -offset 0.3
add_pdn_stripe -grid core -layer M6 -width 0.288 -spacing 0.096 -pitch 5.4 -offset 0.513
add_pdn_connect -grid core -layers {M1 M2}
add_pdn_connect -grid core -layers {M2 M5}
add_pdn_connect -grid core -layers {M5 M6}
if {$top_layer eq "M7"} {
  add_pdn_stripe -grid core -layer M7 -width 0.288 -spacing 0.096 -pitch 10.8 -offset 0.513
  add_pdn_connect -grid core -layers {M6 M7}
}

if {[llength $register_files] > 0} {
  define_pdn_grid -name register_files -voltage_domains CORE -macro \
    -cells [lsort -unique $register_files] -halo {2 2 2 2}
  add_pdn_connect -grid register_files -layers {M4 M5}
}
foreach {pin_layer masters} $blocks {
  set strap_layer [expr {$pin_layer eq "M5" ? "M6" : "M7"}]
  define_pdn_grid -name blocks_$pin_layer -voltage_domains CORE -macro \
    -cells [lsort -unique $masters] -halo {2 2 2 2}
  add_pdn_connect -grid blocks_$pin_layer -layers [list $pin_layer $strap_layer]
}
