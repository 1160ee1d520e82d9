[gold]
tcl dv/mutants/equiv/prepare.tcl gold

[gate]
tcl dv/mutants/equiv/prepare.tcl gate

# one partition per matched net rather than per bit
[collect *]
join *

# Yosys SAT induction first, as in equiv_simple and equiv_induct. A partition that it leaves
# undecided within the time limit goes to PDR in ABC, whose structural hashing merges the
# logic that the two copies share.
[strategy sat]
use sat
depth 5
timeout 30

[strategy pdr]
use sby
engine abc pdr
xprop off
