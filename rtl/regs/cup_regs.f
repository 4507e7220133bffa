rtl/regs/cup_reg_pkg.sv
rtl/regs/cup_regs_apb.sv
rtl/regs/cup_regs_core.sv
rtl/regs/cup_regs_stat.sv
rtl/regs/cup_regs_frame.sv
rtl/regs/cup_regs_chain.sv
rtl/regs/cup_regs_evq.sv
rtl/regs/cup_regs_div.sv
rtl/regs/cup_regs_sum.sv
rtl/regs/cup_regs_met.sv
rtl/regs/cup_regs_common.sv
rtl/regs/cup_regs_window.sv
rtl/regs/cup_regs.sv
