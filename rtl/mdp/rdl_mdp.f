rtl/mdp/rdl_mdp_pkg.sv
rtl/mdp/rdl_mdp_read.sv
rtl/mdp/rdl_mdp_update.sv
rtl/mdp/rdl_mdp_monitor.sv
rtl/mdp/rdl_mdp.sv
