rtl/llr_out/cup_llr_out_pkg.sv
rtl/llr_out/cup_llr_out_pack.sv
rtl/llr_out/cup_llr_out.sv
