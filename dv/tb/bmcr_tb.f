+incdir+.
dv/model/bmcr_resampler_model_pkg.sv
dv/model/bmcr_model_pkg.sv
dv/tests/bmcr_loops_mon.sv
dv/tb/bmcr_tb_apb_if.sv
dv/tb/bmcr_tb_pkg.sv
dv/tb/bmcr_tb_monitors.sv
dv/tb/bmcr_tb_crossing_mon.sv
dv/tb/bmcr_tb.sv
dv/tb/bmcr_tb_cover.sv
dv/formal/bmcr_servo_props.sv
dv/formal/bmcr_servo_bind.sv
dv/formal/bmcr_rate_est_props.sv
dv/formal/bmcr_rate_est_bind.sv
dv/formal/bmcr_ingress_props.sv
dv/formal/bmcr_ingress_bind.sv
