rtl/bmcr_pkg.sv
rtl/bmcr_sp_ram.sv
rtl/bmcr_resampler.sv
dv/model/bmcr_resampler_model_pkg.sv
dv/unit/resampler/bmcr_resampler_tb.sv
