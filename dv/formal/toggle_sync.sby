[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS bmcr_sync.sv bmcr_toggle_sync.sv bmcr_toggle_sync_props.sv bmcr_toggle_sync_formal.sv --top bmcr_toggle_sync_formal
prep -top bmcr_toggle_sync_formal

[files]
../../rtl/bmcr_sync.sv
../../rtl/bmcr_toggle_sync.sv
bmcr_toggle_sync_props.sv
bmcr_toggle_sync_formal.sv
