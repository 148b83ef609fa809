`ifndef BMCR_NETLIST
bind bmcr_rate_est bmcr_rate_est_props u_rate_est_props (.*);
`endif
