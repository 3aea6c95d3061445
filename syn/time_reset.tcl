# Once placement has buffered the reset net, time rst_n like any other input. The constraints
# are read again with nk_time_reset set, which takes the reset's false path back out.
set ::nk_time_reset 1
read_sdc [file join [file dirname [info script]] nk_ntb_top.sdc]
