# Split the elaborated top into one design per unit and the top-level wiring
set source $::env(NTV_CANONICAL)
set parts $::env(NTV_PARTS)
set units $::env(NTV_UNITS)

# Replace a part only when its design changed, so that make keeps the older netlist
proc write_part { parts design } {
  set dir $parts/$design/results/asap7/$design/base
  file mkdir $dir
  set file $dir/1_1_yosys_canonicalize.rtlil
  yosys write_rtlil $file.new
  if { [file exists $file] } {
    set old [open $file r]
    set new [open $file.new r]
    set same [expr { [read $old] eq [read $new] }]
    close $old
    close $new
    if { $same } {
      file delete $file.new
      puts "split: $design unchanged"
      return
    }
  }
  file rename -force $file.new $file
  puts "split: $design written"
}

yosys read_rtlil $source
yosys hierarchy -check -top ntv_top
yosys design -save whole

# Write each unit under its plain module name
foreach unit $units {
  set module "ntv_${unit}\$ntv_top.u_${unit}"
  yosys design -load whole
  yosys hierarchy -top $module
  yosys rename $module ntv_$unit
  write_part $parts ntv_$unit
}

# Write the top with every unit as a black box. The flow's keep_hierarchy needs a cost for
# each black box, and any cost will do because the top is never flattened into a parent.
yosys design -load whole
foreach unit $units {
  set module "ntv_${unit}\$ntv_top.u_${unit}"
  yosys rename $module ntv_$unit
  yosys chtype -map $module ntv_$unit ntv_top
  yosys blackbox ntv_$unit
  yosys setattr -mod -set gate_cost_equivalent 1 =ntv_$unit
}
yosys hierarchy -top ntv_top
write_part $parts ntv_top
