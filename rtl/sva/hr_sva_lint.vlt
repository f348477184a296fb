`verilator_config

// Waive the reset seen as synchronous, because checkers sample it only in disable iff
lint_off -rule SYNCASYNCNET -file "*" -match "*Signal flopped as both synchronous and async: 'rst_n'*"

// Waive the same for the synchronized reset of hr_top, which reaches the checkers as their rst_n
lint_off -rule SYNCASYNCNET -file "*" -match "*Signal flopped as both synchronous and async: 'hr_top.u_reset_sync.stage2_q'*"

// Waive the same for checker resets that also cover an abort, a flush or a clear
lint_off -rule SYNCASYNCNET -file "*" -match "*Signal flopped as both synchronous and async: '*__Vcellinp__u_*_chk__rst_n'*"

// Waive the same for the angle checker's block reset, which clears its count of table reads owed
// across aborts
lint_off -rule SYNCASYNCNET -file "*" -match "*Signal flopped as both synchronous and async: '*u_angle_chk.stream_rst_n'*"
