`verilator_config

// the cell models carry timing checks and path delays, which a zero-delay run does not use
lint_off -rule SPECIFYIGN -file "*asap7sc7p5t_*"

// the cell models set a timescale and the rtl does not, which changes nothing without delays
lint_off -rule TIMESCALEMOD
