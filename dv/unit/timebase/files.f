rtl/bmcr_pkg.sv
rtl/bmcr_sync.sv
rtl/bmcr_timebase.sv
dv/unit/timebase/bmcr_timebase_tb.sv
