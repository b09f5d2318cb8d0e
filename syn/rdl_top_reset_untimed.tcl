# Reset release untimed before the clock tree

# Leave rst_ni untimed from the floorplan through placement. Until placement
# has buffered it, the reset is one net to about 3,700 flops, and timing its
# release there only upsizes cells for a net that the buffering replaces.
set_false_path -from [get_ports rst_ni]
