[options]
mode bmc
depth 46

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS bmcr_pkg.sv bmcr_clock_gate.sv bmcr_loop_alu.sv bmcr_lock_runs.sv bmcr_rate_est.sv bmcr_rate_est_props.sv bmcr_rate_est_bind.sv bmcr_rate_est_formal.sv --top bmcr_rate_est_formal
prep -top bmcr_rate_est_formal
flatten
cutpoint w:*stream_*_q
opt_clean -purge
setundef -undriven -anyseq
opt -fast -purge

[files]
../../rtl/bmcr_pkg.sv
../../rtl/bmcr_clock_gate.sv
../../rtl/bmcr_loop_alu.sv
../../rtl/bmcr_lock_runs.sv
../../rtl/bmcr_rate_est.sv
bmcr_rate_est_props.sv
bmcr_rate_est_bind.sv
bmcr_rate_est_formal.sv
