# The RFC slot data flops on gated clocks become enable flops on the main
# clock, because the proof's model has a single clock
proc selected {pattern} {
  set name selection_[pid].txt
  yosys select -write $name {*}[split $pattern " "]
  set handle [open $name]
  set items [split [string trim [read $handle]] "\n"]
  close $handle
  file delete $name
  return $items
}

proc local_name {item} {
  set name [join [lrange [split $item /] 1 end] /]
  if {[string index $name 0] ne "\$"} {
    set name "\\$name"
  }
  return $name
}

set count 0
foreach clock [selected "w:*.u_gate.gclk"] {
  set module [lindex [split $clock /] 0]
  set wire [join [lrange [split $clock /] 1 end] /]
  set prefix [string range $wire 0 end-[string length ".gclk"]]
  set pattern [string map {[ ? ] ?} $wire]
  yosys cd $module
  foreach cell [selected "w:$pattern %a %co1 t:\$dff %i"] {
    set name [local_name $cell]
    set cell_pattern [string map {[ ? ] ?} [join [lrange [split $cell /] 1 end] /]]
    yosys chtype -set \$dffe c:$cell_pattern
    yosys setparam -set EN_POLARITY 1 c:$cell_pattern
    yosys connect -port $name EN [local_name $module/$prefix.en]
    yosys connect -port $name CLK clk
    incr count
  }
  yosys cd ..
}
puts "ungated $count flops"
yosys opt_clean
