`verilator_config

// the ingress compares whole ns only, and the loops take their times from the
// measurement records, so the fraction of local time has no reader
lint_off -rule UNUSEDSIGNAL -file "*/bmcr_top.sv" -match "*'now'[15:0]*"

// disable iff of the concurrent assertions reads the asynchronous reset
lint_off -rule SYNCASYNCNET
