# Yosys elaboration check of one configuration (file list in $FLIST).
# Fails on: an unintended latch (the clock-gate model wh_clk_gate holds the only intended
# one), a combinational loop, an undriven or a multiply driven net.
yosys read_slang -f $::env(FLIST) --top wh_core
yosys hierarchy -check -top wh_core
yosys proc
yosys select -assert-none */t:\$dlatch */t:\$adlatch */t:\$dlatchsr %u %u wh_clk_gate/* %d
yosys flatten
yosys opt_clean
yosys check -assert
