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

# x modelling stays off. A flop with no reset then starts from a free value on each side, so
# its partition can fail here although it is equivalent, but with x modelling PDR had not
# decided the o_prep partition of M180 after two minutes.
[strategy pdr]
use sby
engine abc pdr
xprop off
