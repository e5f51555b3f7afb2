# Count of signal nets without routing in a routed database (ABY_ROUTED_DB)

# The router publishes no count of unrouted nets, and the flow's own
# design_is_routed only answers yes or no. We count with the same rule (a
# non-special net of two or more pins with no wire) and fail if the two
# disagree.
read_db $::env(ABY_ROUTED_DB)
set block [ord::get_db_block]

set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net isConnectedByAbutment]} {
    continue
  }
  set pins [expr {[$net getBTermCount] + [llength [$net getITerms]]}]
  if {$pins > 1 && [$net getWire] == "NULL"} {
    incr unrouted
    if {$unrouted <= 20} {
      puts "unrouted net [$net getName]"
    }
  }
}

if {($unrouted == 0) != [$block designIsRouted 0]} {
  error "count of $unrouted unrouted nets disagrees with design_is_routed"
}
puts "unrouted_nets $unrouted"
