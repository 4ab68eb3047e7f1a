`verilator_config

// Records of the BMCA engine are drained at the top, because no BMCA message is two-step
lint_off -rule UNUSEDSIGNAL -file "*/atw_ptp.v" -match "*'rec_valid'*"

// The servo state is exported for status and debug only
lint_off -rule UNUSEDSIGNAL -file "*/atw_ptp.v" -match "*'servo_state'*"
