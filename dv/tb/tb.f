dv/tb/tb_pkg.sv
dv/tb/tb_link_pkg.sv
dv/tb/tb_fabric_pkg.sv
dv/tb/tb_cover_pkg.sv
dv/tb/tb_top.sv
formal/dcb_props_bind.sv
