// Request checker in every fnp_acc
bind fnp_acc fnp_acc_requests_check #(.LANES(LANES)) u_requests_check (.*);
