rtl/fft/cup_fft_pkg.sv
rtl/fft/cup_fft_twiddle_pkg.sv
rtl/fft/cup_fft_delay.sv
rtl/fft/cup_fft_bf.sv
rtl/fft/cup_fft_twiddle.sv
rtl/fft/cup_fft_core.sv
rtl/fft/cup_fft_window.sv
rtl/fft/cup_fft_ring.sv
rtl/fft/cup_fft.sv
