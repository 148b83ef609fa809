[options]
mode bmc
depth 26
multiclock on

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS bmcr_pkg.sv bmcr_sp_ram_stub.sv bmcr_clock_gate.sv bmcr_ingress_fifo.sv bmcr_ts_store.sv bmcr_ingress.sv bmcr_ingress_props.sv bmcr_ingress_bind.sv bmcr_ingress_formal.sv --top bmcr_ingress_formal
prep -top bmcr_ingress_formal
flatten
opt_clean -purge
setundef -undriven -anyseq
opt -fast -purge

[files]
../../rtl/bmcr_pkg.sv
../../rtl/bmcr_clock_gate.sv
../../rtl/bmcr_ingress_fifo.sv
../../rtl/bmcr_ts_store.sv
../../rtl/bmcr_ingress.sv
bmcr_sp_ram_stub.sv
bmcr_ingress_props.sv
bmcr_ingress_bind.sv
bmcr_ingress_formal.sv
