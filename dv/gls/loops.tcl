# gates from their liberty functions, flops, latches and macros as black boxes
foreach lib $::env(LOOP_GATE_LIBS) {
  yosys read_liberty $lib
}
foreach lib $::env(LOOP_BLACKBOX_LIBS) {
  yosys read_liberty -lib $lib
}

yosys read_verilog $::env(LOOP_NETLIST)
yosys hierarchy -check -top $::env(LOOP_TOP)
yosys flatten -noscopeinfo

# scc follows every bit on its own, so paths between slices of one bus form no loop
yosys tee -o $::env(LOOP_OUT)/scc.txt scc
yosys tee -o $::env(LOOP_OUT)/check.txt check -assert
