source $::env(SCRIPTS_DIR)/util.tcl

# global connections
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

if {$::env(PZL_MACRO) == 1} {
  # sub-block, the platform's block grid with its ring and pins on M4 and M5
  define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M5}
  add_pdn_ring -grid {top} -layers {M5 M4} -widths {0.12 0.12} -spacings {0.072} \
    -core_offset {0.084}
  add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
  add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
  add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.976} \
    -offset {1.5} -extend_to_core_ring
  add_pdn_connect -grid {top} -layers {M1 M2}
  add_pdn_connect -grid {top} -layers {M2 M5}
  add_pdn_connect -grid {top} -layers {M4 M5}
} else {
  # unit or rest, standard cell grid and core ring with pins on M6
  define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
  add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
  add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
  add_pdn_ring -grid {top} -layers {M5 M6} -widths {0.504 0.544} -spacings {0.096} \
    -core_offset {0.504}
  add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.16} \
    -offset {1.50} -extend_to_core_ring
  add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {4.32} \
    -offset {1.504} -extend_to_core_ring
  add_pdn_connect -grid {top} -layers {M1 M2}
  add_pdn_connect -grid {top} -layers {M2 M5}
  add_pdn_connect -grid {top} -layers {M5 M6}
}

# sub-block macros and register file tiles
# Both core grids leave out the area of every macro, and the platform's grid
# for a parent of macros only joins M5 to M6 over them, which leaves the M4
# power pins of the tiles open, so the tiles get a grid of their own that
# joins M4 to M5.
set block_masters [dict create]
set tile_masters [dict create]
foreach macro [find_macros] {
  set name [[$macro getMaster] getName]
  if {[string match fakeregfile* $name]} {
    dict set tile_masters $name 1
  } else {
    dict set block_masters $name 1
  }
}

set halo_x $::env(MACRO_ROWS_HALO_X)
set halo_y $::env(MACRO_ROWS_HALO_Y)
if {[dict size $block_masters] > 0} {
  define_pdn_grid -macro -cells [dict keys $block_masters] \
    -halo "$halo_x $halo_y $halo_x $halo_y" -voltage_domains {CORE} -name {block_grid}
  add_pdn_connect -grid {block_grid} -layers {M5 M6}
}
if {[dict size $tile_masters] > 0} {
  define_pdn_grid -macro -cells [dict keys $tile_masters] \
    -halo "$halo_x $halo_y $halo_x $halo_y" -voltage_domains {CORE} -name {tile_grid}
  add_pdn_connect -grid {tile_grid} -layers {M4 M5}
}
