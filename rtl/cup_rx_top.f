rtl/pkg/cup_pkg.sv
rtl/common/cup_sync.sv
rtl/common/cup_fifo.sv
rtl/common/cup_ram_sp.sv
-f rtl/common/cup_common.f
-f rtl/regs/cup_regs.f
-f rtl/switch/cup_switch.f
-f rtl/acq/cup_acq.f
-f rtl/loops/cup_loops.f
-f rtl/timebase/cup_timebase.f
-f rtl/ingest/cup_ingest.f
-f rtl/ephem/cup_ephem.f
-f rtl/derot/cup_derot.f
-f rtl/resamp/cup_resamp.f
-f rtl/fft/cup_fft.f
-f rtl/chest/cup_chest.f
-f rtl/profile/cup_profile.f
-f rtl/eq/cup_eq.f
-f rtl/select/cup_select.f
-f rtl/llr_out/cup_llr_out.f
rtl/cup_rx_chain.sv
rtl/cup_rx_top.sv
