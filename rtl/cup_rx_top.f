rtl/pkg/cup_pkg.sv
rtl/common/cup_sync.sv
rtl/common/cup_fifo.sv
rtl/common/cup_ram_sp.sv
