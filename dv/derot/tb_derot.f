rtl/pkg/cup_pkg.sv
-f rtl/common/cup_common.f
-f rtl/derot/cup_derot.f
dv/derot/tb_derot.sv
