# The reset tree and the clock tree are built, so the reset input is timed from here on and
# recovery and removal at the registers are checked by repair and sign-off.
unset_path_exceptions -from [get_ports rst_ni]
