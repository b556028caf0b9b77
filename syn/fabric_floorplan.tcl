# BOX BLOCKS BY STAGE
# Each stage is a column of boxes, stage m on the left where the links enter and stage 0
# on the right where they leave. Box b of a stage below m sits in row b, which keeps each
# link between two stages inside the channel between their columns. A stage-m box feeds
# the two stage m-1 boxes of its labels, so box b of stage m sits in row 2b, or in row
# 2(b - rows/2) + 1 for the upper half, beside them.
set block [ord::get_db_block]
set site [[lindex [$block getRows] 0] getSite]
set site_width [ord::dbu_to_microns [$site getWidth]]
set row_height [ord::dbu_to_microns [$site getHeight]]
set core [$block getCoreArea]
set core_x [ord::dbu_to_microns [$core xMin]]
set core_y [ord::dbu_to_microns [$core yMin]]

set stage_m $::env(FABRIC_STAGE_M)
set rows [expr { 1 << ($stage_m - 1) }]
set channel_x $::env(FABRIC_CHANNEL_X)
set channel_y $::env(FABRIC_CHANNEL_Y)
set edge_x $::env(FABRIC_EDGE_X)
set edge_y $::env(FABRIC_EDGE_Y)

set placed 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master getName] ne "uk_box" } {
    continue
  }
  # Flat names keep the generate scopes, with or without escaped brackets.
  if { ![regexp {g_stage\\?\[(\d+)\\?\]\.g_box\\?\[(\d+)\\?\]} [$inst getName] -> stage box] } {
    error "box instance [$inst getName] has no stage and box index"
  }
  set box_width [ord::dbu_to_microns [$master getWidth]]
  set box_height [ord::dbu_to_microns [$master getHeight]]

  set column [expr { $stage_m - $stage }]
  if { $stage == $stage_m } {
    set row [expr { 2 * ($box % ($rows / 2)) + $box / ($rows / 2) }]
  } else {
    set row $box
  }

  # Lower left corner on the site and row grid
  set x [expr { $edge_x + $column * ($box_width + $channel_x) }]
  set y [expr { $edge_y + $row * ($box_height + $channel_y) }]
  set x [expr { $core_x + round(($x - $core_x) / $site_width) * $site_width }]
  set y [expr { $core_y + round(($y - $core_y) / $row_height) * $row_height }]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0
  incr placed
}

set expected [expr { ($stage_m + 1) * $rows }]
if { $placed != $expected } {
  error "placed $placed box blocks, expected $expected"
}
puts "fabric floorplan: $placed box blocks in [expr { $stage_m + 1 }] columns of $rows"
