rtl/dc/rdl_dc_bank.sv
rtl/dc/rdl_dc_tag_copy.sv
rtl/dc/rdl_dc_victim.sv
rtl/dc/rdl_dc_state.sv
rtl/dc/rdl_dc_pin.sv
rtl/dc/rdl_dc_drain.sv
rtl/dc/rdl_dc.sv
