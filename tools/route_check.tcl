# Counts signal nets with two or more pins and no wire in a routed layout (LAYOUT_DB)
read_db $::env(LAYOUT_DB)
set unrouted 0
set nets 0
foreach net [[ord::get_db_block] getNets] {
  set kind [$net getSigType]
  if {$kind eq "POWER" || $kind eq "GROUND"} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
    puts "unrouted net [$net getName]"
  }
}
puts "route_check: nets $nets unrouted $unrouted"
