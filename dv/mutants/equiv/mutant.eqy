[gold]
tcl dv/mutants/equiv/prepare.tcl gold

[gate]
tcl dv/mutants/equiv/prepare.tcl gate

# one partition per matched net rather than per bit
[collect *]
join *

# PDR in ABC, whose structural hashing merges the logic that the two copies share, with an
# unknown value of the original taken as a match, so that a flop with no reset may start from
# anything. The sat strategy is not used, because it passed a flop whose two copies differ.
[strategy pdr]
use sby
engine abc pdr
timeout 600

# Without x modelling the two copies of a flop with no reset start from values of their own,
# so its partition can fail here although it is equivalent.
[strategy pdr_defined]
use sby
engine abc pdr
xprop off
