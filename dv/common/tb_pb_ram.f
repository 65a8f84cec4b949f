rtl/common/pb_ram_pkg.sv
rtl/common/pb_ram_rows.sv
rtl/common/pb_ram_held.sv
rtl/common/pb_ram_1p.sv
rtl/common/pb_ram_1r1w.sv
-f dv/macros/macros.f
dv/common/tb_pb_ram.sv
