[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS bmcr_pkg.sv bmcr_sp_ram_stub.sv bmcr_sched_arb.sv bmcr_sched_arb_props.sv bmcr_sched_arb_formal.sv --top bmcr_sched_arb_formal
prep -top bmcr_sched_arb_formal
setundef -undriven -anyseq

[files]
../../rtl/bmcr_pkg.sv
../../rtl/bmcr_sched_arb.sv
bmcr_sp_ram_stub.sv
bmcr_sched_arb_props.sv
bmcr_sched_arb_formal.sv
