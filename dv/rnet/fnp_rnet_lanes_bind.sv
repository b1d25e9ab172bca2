// Lane checker in every fnp_rnet
bind fnp_rnet fnp_rnet_lanes_check #(.LANES(LANES)) u_lanes_check (.*);
