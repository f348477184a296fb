`verilator_config

// Waive the reset seen as synchronous, because checkers sample it only in disable iff
lint_off -rule SYNCASYNCNET -file "*" -match "*Signal flopped as both synchronous and async: 'rst_n'*"
