[options]
mode bmc
depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS bmcr_pkg.sv bmcr_loop_alu.sv bmcr_lock_runs.sv bmcr_servo.sv bmcr_servo_props.sv bmcr_servo_bind.sv bmcr_servo_formal.sv --top bmcr_servo_formal
prep -top bmcr_servo_formal
flatten
opt_clean -purge
setundef -undriven -anyseq
opt -fast -purge

[files]
../../rtl/bmcr_pkg.sv
../../rtl/bmcr_loop_alu.sv
../../rtl/bmcr_lock_runs.sv
../../rtl/bmcr_servo.sv
bmcr_servo_props.sv
bmcr_servo_formal.sv
bmcr_servo_bind.sv
