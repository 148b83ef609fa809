[options]
mode bmc
depth 40

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DBMCR_PROOF_ORDER_ONLY bmcr_pkg.sv bmcr_sp_ram_stub.sv bmcr_resampler.sv bmcr_resampler_props.sv bmcr_resampler_formal.sv --top bmcr_resampler_formal -G ProofTaps=8
prep -top bmcr_resampler_formal
flatten
opt_clean -purge
setundef -undriven -anyseq
opt -fast -purge

[files]
../../rtl/bmcr_pkg.sv
../../rtl/bmcr_resampler.sv
bmcr_sp_ram_stub.sv
bmcr_resampler_props.sv
bmcr_resampler_formal.sv
