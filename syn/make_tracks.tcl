set tech [ord::get_db_tech]

proc layer_um { layer field } {
  return [ord::dbu_to_microns [$layer $field]]
}

# SIGNAL LAYERS
# Metal1 to Metal5 share one grid, vertical tracks at the Metal2 pitch (the site width)
# and horizontal tracks at the Metal1 pitch (nine to a row). The platform's tracks put
# Metal2 and Metal4 at 0.42 um, under their 0.48 um pitch, so a via pad on Metal2 broke
# the spacing to the wire on the next track.
set vertical_pitch [layer_um [$tech findLayer Metal2] getPitch]
set horizontal_pitch [layer_um [$tech findLayer Metal1] getPitch]

foreach name {Metal1 Metal2 Metal3 Metal4 Metal5} {
  make_tracks $name -x_offset 0 -x_pitch $vertical_pitch \
    -y_offset 0 -y_pitch $horizontal_pitch
}

# TOP METALS
foreach name {TopMetal1 TopMetal2} {
  set layer [$tech findLayer $name]
  set pitch [layer_um $layer getPitch]
  set offset [layer_um $layer getOffset]
  make_tracks $name -x_offset $offset -x_pitch $pitch -y_offset $offset -y_pitch $pitch
}
