[options]
mode prove
multiclock on

[engines]
abc pdr

[script]
read_slang -DSYNTHESIS bmcr_sync.sv bmcr_clock_gate.sv bmcr_async_fifo.sv bmcr_async_fifo_props.sv bmcr_async_fifo_formal.sv --top bmcr_async_fifo_formal
prep -top bmcr_async_fifo_formal

[files]
../../rtl/bmcr_sync.sv
../../rtl/bmcr_clock_gate.sv
../../rtl/bmcr_async_fifo.sv
bmcr_async_fifo_props.sv
bmcr_async_fifo_formal.sv
