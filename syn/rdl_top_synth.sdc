# Ronda-LSU constraints for synthesis only

# Leave the release of rst_ni untimed in synthesis. The reset is one
# unbuffered net to about 3,700 flops until the layout buffers it, so its
# recovery and removal cannot be met or judged here. The layout and the
# final timing read rdl_top.sdc alone and time it.
set_false_path -from [get_ports rst_ni]
