rtl/bmcr_pkg.sv
rtl/bmcr_loop_alu.sv
rtl/bmcr_lock_runs.sv
rtl/bmcr_servo.sv
dv/model/bmcr_loop_model_pkg.sv
dv/unit/servo/bmcr_servo_tb.sv
