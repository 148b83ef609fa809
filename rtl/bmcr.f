rtl/bmcr_pkg.sv
rtl/bmcr_sync.sv
rtl/bmcr_reset_sync.sv
rtl/bmcr_toggle_sync.sv
rtl/bmcr_sp_ram.sv
rtl/bmcr_clock_gate.sv
rtl/bmcr_async_fifo.sv
rtl/bmcr_timebase.sv
rtl/bmcr_ingress_fifo.sv
rtl/bmcr_ts_store.sv
rtl/bmcr_ingress.sv
rtl/bmcr_sched_arb.sv
rtl/bmcr_sched_meas.sv
rtl/bmcr_sched_play.sv
rtl/bmcr_sched.sv
rtl/bmcr_resampler.sv
rtl/bmcr_tdm_framer.sv
rtl/bmcr_codec_port.sv
rtl/bmcr_regs_word.sv
rtl/bmcr_regs_counter.sv
rtl/bmcr_regs_stream.sv
rtl/bmcr_regs_commit.sv
rtl/bmcr_regs.sv
rtl/bmcr_loop_alu.sv
rtl/bmcr_lock_runs.sv
rtl/bmcr_servo.sv
rtl/bmcr_rate_est.sv
rtl/bmcr_top.sv
