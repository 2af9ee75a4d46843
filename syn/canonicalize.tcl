# Unit names and the formatter ROM, applied after elaboration

# slang names each unit module after its instance, so give the units their
# plain names for SYNTH_KEEP_MODULES
if {$::env(DESIGN_NAME) == "ura_top"} {
  foreach unit {ports vc fmt prs itg rty lan} {
    yosys rename "ura_${unit}\$ura_top.u_${unit}" ura_$unit
    yosys chtype -set ura_$unit ura_top/u_$unit
  }
}

# The microcode ROM is a constant table meant to become logic. Expanding the
# formatter's indexed selects into multiplexers now keeps Yosys from inferring
# it as a ROM, which the memory size check would refuse.
if {$::env(DESIGN_NAME) in {ura_top ura_fmt}} {
  yosys bmuxmap ura_fmt
}
