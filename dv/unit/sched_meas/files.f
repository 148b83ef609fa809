rtl/bmcr_pkg.sv
rtl/bmcr_sched_meas.sv
dv/unit/sched_meas/bmcr_sched_meas_tb.sv
