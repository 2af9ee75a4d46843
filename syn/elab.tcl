# Elaboration check of the whole design: no latch, loop, undriven or multiply driven net
yosys read_slang -f rtl/ura_top.f --top ura_top
yosys hierarchy -check -top ura_top
yosys proc
yosys flatten
yosys opt_clean
yosys check -assert
yosys select -assert-none {t:$dlatch t:$adlatch t:$dlatchsr t:$sr}
yosys stat
