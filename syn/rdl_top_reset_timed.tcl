# Reset release timed from the clock tree on

# Remove the placement exception, so that the clock tree stage, routing and
# the final timing check recovery and removal of rst_ni at every corner.
unset_path_exceptions -from [get_ports rst_ni]
