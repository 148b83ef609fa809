dv/formal/bmcr_async_fifo_props.sv
dv/formal/bmcr_async_fifo_formal.sv
dv/formal/bmcr_toggle_sync_props.sv
dv/formal/bmcr_toggle_sync_formal.sv
dv/formal/bmcr_sched_arb_props.sv
dv/formal/bmcr_sched_arb_formal.sv
dv/formal/bmcr_resampler_props.sv
dv/formal/bmcr_resampler_formal.sv
dv/formal/bmcr_formal_tb.sv
