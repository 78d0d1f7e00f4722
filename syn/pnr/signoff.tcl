# Sign-off figures of the routed block

set signoff_file $::env(REPORTS_DIR)/6_signoff.rpt
close [open $signoff_file w]

# Start a titled section
proc signoff_section {file title} {
  set channel [open $file a]
  puts $channel "== $title"
  close $channel
}

# Report the worst setup and hold paths of each corner
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    signoff_section $signoff_file "paths $corner $delay"
    report_checks -path_delay $delay -scenes $corner -group_path_count 1 -digits 1 \
      -no_line_splits >> $signoff_file
  }
}

# Check that every port has its delays and every endpoint is timed
signoff_section $signoff_file "constraint gaps"
check_setup -verbose -no_input_delay -no_output_delay -unconstrained_endpoints >> $signoff_file

# Check the wiring
set routed [design_is_routed -verbose]
signoff_section $signoff_file "routed"
set channel [open $signoff_file a]
puts $channel "routed $routed"
close $channel

puts "signoff: wrote $signoff_file"
