`ifndef BMCR_NETLIST
bind bmcr_ingress bmcr_ingress_props u_ingress_props (.*);
`endif
