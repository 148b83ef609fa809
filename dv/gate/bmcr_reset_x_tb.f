rtl/bmcr_pkg.sv
dv/gate/fakeram7_2048x39.sv
dv/gate/fakeram7_128x64.sv
dv/gate/bmcr_reset_x_tb.sv
