// Vector-unit checkers in every instance
bind fnp_vpu fnp_vpu_check u_vpu_check (.*);
bind fnp_vpu_load fnp_vpu_load_check u_load_check (.*);
bind fnp_vpu_store fnp_vpu_store_check u_store_check (.*);
