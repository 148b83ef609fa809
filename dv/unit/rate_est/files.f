rtl/bmcr_pkg.sv
rtl/bmcr_clock_gate.sv
rtl/bmcr_loop_alu.sv
rtl/bmcr_lock_runs.sv
rtl/bmcr_rate_est.sv
dv/model/bmcr_loop_model_pkg.sv
dv/unit/rate_est/bmcr_rate_est_tb.sv
