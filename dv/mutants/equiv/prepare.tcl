set side [lindex $argv 0]
set top $::env(EQUIV_TOP)

yosys read_slang -D SYNTHESIS --keep-hierarchy --top $top -f $::env(EQUIV_[string toupper $side])
yosys hierarchy -top $top
yosys proc
yosys blackbox dfh_ram_* dfh_clk_gate*
yosys flatten
yosys memory -nomap
yosys memory_map
yosys opt_clean

# RAM and clock gate wrappers are cut alike on both sides, so that their inputs are
# compared as outputs and their outputs are shared inputs
yosys cd $top
yosys select -set cut t:dfh_ram_* t:dfh_clk_gate*
yosys expose @cut %ci1 @cut %d
yosys expose -input @cut %co1 @cut %d
yosys delete @cut
yosys cd
yosys opt_clean
yosys hierarchy -top $top
