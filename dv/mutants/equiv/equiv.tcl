set top $::env(EQUIV_TOP)
foreach side {gold gate} {
  yosys design -reset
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
  yosys rename $top $side
  yosys design -stash $side
}

# wires matched by name
yosys design -reset
yosys design -copy-from gold -as gold gold
yosys design -copy-from gate -as gate gate
yosys equiv_make gold gate equiv
yosys hierarchy -top equiv

# Cells of the two copies that read the same signals are merged first, and equivalence cells
# that drive nothing are removed, so the SAT calls cover only the logic that the fault changed.
# equiv_struct is not used, because its merges assume that every equivalence cell holds, and
# with it rows that their tests kill were proved.
yosys opt_merge
yosys opt_clean
yosys equiv_simple
yosys equiv_induct
yosys equiv_status -assert
