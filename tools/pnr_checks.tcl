read_db $::env(PNR_RESULTS)/6_final.odb

puts "PNR-OPENS [check_wiring]"
puts "PNR-OBSTRUCTIONS [llength [[ord::get_db_block] getObstructions]]"
drt::check_drc -output_file $::env(PNR_DRC_REPORT)
