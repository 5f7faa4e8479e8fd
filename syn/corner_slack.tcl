foreach corner {slow fast} {
  foreach delay {max min} {
    puts "corner $corner $delay"
    report_checks -path_delay $delay -corner $corner -format slack_only -digits 3
  }
}
exit
