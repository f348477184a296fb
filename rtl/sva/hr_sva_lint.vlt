`verilator_config

// Waive the reset seen as synchronous, because checkers sample it only in disable iff
lint_off -rule SYNCASYNCNET -file "*" -match "*Signal flopped as both synchronous and async: 'rst_n'*"

// Waive the same for the synchronized reset of hr_top, which reaches the checkers as their rst_n
lint_off -rule SYNCASYNCNET -file "*" -match "*Signal flopped as both synchronous and async: 'hr_top.u_reset_sync.stage2_q'*"

// Waive the same for the frame and path resets that hold units clear during an abort, under their
// own name or as the rst_n of a submodule
lint_off -rule SYNCASYNCNET -file "*" -match "*Signal flopped as both synchronous and async: '*frame_rst_n'*"
lint_off -rule SYNCASYNCNET -file "*" -match "*Signal flopped as both synchronous and async: '*path_rst_n'*"
lint_off -rule SYNCASYNCNET -file "*" -match "*Signal flopped as both synchronous and async: '*.rst_n'*"

// Waive the same for the checker resets of the post units, which also cover an abort
lint_off -rule SYNCASYNCNET -file "*" -match "*Signal flopped as both synchronous and async: '*__Vcellinp__u_*_chk__rst_n'*"
