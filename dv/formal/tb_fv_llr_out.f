rtl/pkg/cup_pkg.sv
rtl/llr_out/cup_llr_out_pkg.sv
rtl/macros/fakeram7_2048x39.sv
rtl/common/cup_ram_sp.sv
rtl/common/cup_fifo.sv
rtl/llr_out/cup_llr_out_pack.sv
rtl/llr_out/cup_llr_out.sv
dv/formal/fv_llr_out.sv
dv/formal/tb_fv_llr_out.sv
