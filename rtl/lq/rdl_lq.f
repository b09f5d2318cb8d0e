rtl/lq/rdl_lq_pkg.sv
rtl/lq/rdl_lq_select.sv
rtl/lq/rdl_lq_barrier.sv
rtl/lq/rdl_lq_issue.sv
rtl/lq/rdl_lq_status.sv
rtl/lq/rdl_lq_cross.sv
rtl/lq/rdl_lq_entries.sv
rtl/lq/rdl_lq.sv
