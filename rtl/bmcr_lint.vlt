`verilator_config

// the servo and the rate estimator are not built, so their inputs have no reader yet
lint_off -rule UNUSEDSIGNAL -file "*/bmcr_top.sv" -match "*'tick'*"
lint_off -rule UNUSEDSIGNAL -file "*/bmcr_top.sv" -match "*_meas*"
lint_off -rule UNUSEDSIGNAL -file "*/bmcr_top.sv" -match "*'prod_*"
lint_off -rule UNUSEDSIGNAL -file "*/bmcr_top.sv" -match "*'loop_ctl'*"

// the fraction of local time is read only by the servo
lint_off -rule UNUSEDSIGNAL -file "*/bmcr_top.sv" -match "*'now'[15:0]*"

// disable iff of the concurrent assertions reads the asynchronous reset
lint_off -rule SYNCASYNCNET
