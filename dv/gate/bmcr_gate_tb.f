+incdir+.
rtl/bmcr_pkg.sv
dv/gate/fakeram7_2048x39.sv
dv/gate/fakeram7_128x64.sv
-f dv/tb/bmcr_tb.f
