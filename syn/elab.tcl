# Whole-design elaboration checks
yosys read_slang -Irtl/include -f rtl/all.f --top al_top
yosys hierarchy -top al_top
yosys proc
yosys flatten
yosys opt_clean
yosys check -assert -allow-tbuf
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$latch t:\$sr
