`verilator_config

// Waive the reset seen as synchronous, because checkers sample it only in disable iff
lint_off -rule SYNCASYNCNET -file "*" -match "*Signal flopped as both synchronous and async: 'rst_n'*"

// Waive the same for the synchronized reset of hr_top, which reaches the checkers as their rst_n
lint_off -rule SYNCASYNCNET -file "*" -match "*Signal flopped as both synchronous and async: 'hr_top.u_reset_sync.stage2_q'*"
