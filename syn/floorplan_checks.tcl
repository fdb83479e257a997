# check_setup's search for unconstrained endpoints ran for over 30 minutes on
# lg_output_rec (job table port of 26,176 bits) before the floorplan began.
# syn/lg.sdc gives every port a delay, so these modules run the other checks.
rename check_setup lg_check_setup_every
proc check_setup {args} {
  lg_check_setup_every -no_clock -multiple_clock -no_input_delay -loops -generated_clocks
}
