`ifndef BMCR_NETLIST
bind bmcr_servo bmcr_servo_props u_servo_props (.*);
`endif
