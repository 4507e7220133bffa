FFT_CASES := random ofdm tones inverse abort reset exponent_edge flush_edge anchor head head_room
FFT_TESTS := $(addprefix fft_,$(FFT_CASES))
TESTS += $(FFT_TESTS)

.PHONY: test-fft $(FFT_TESTS)

# $(1) case, $(2) seed
define fft_case
	$(call run_test,fft_$(1),$(PYTHON) dv/fft/gen.py --case $(1) --seed $(2) --out $(BUILD)/fft/fft_$(1) && $(call sim_run,dv/fft/tb_fft.f,tb_fft,$(2),+dir=$(BUILD)/fft/fft_$(1) $(call sim_random_start,$(2),cup_fft)) && $(PYTHON) dv/fft/check.py $(BUILD)/fft/fft_$(1))
endef

fft_random:
	$(call fft_case,random,3)

fft_ofdm:
	$(call fft_case,ofdm,5)

fft_tones:
	$(call fft_case,tones,7)

fft_inverse:
	$(call fft_case,inverse,11)

fft_abort:
	$(call fft_case,abort,13)

fft_reset:
	$(call fft_case,reset,17)

fft_exponent_edge:
	$(call fft_case,exponent_edge,19)

fft_flush_edge:
	$(call fft_case,flush_edge,23)

fft_anchor:
	$(call fft_case,anchor,29)

fft_head:
	$(call fft_case,head,31)

fft_head_room:
	$(call fft_case,head_room,37)

test-fft:
	@mkdir -p $(BUILD)/test
	@$(MAKE) --no-print-directory -k -j 6 $(FFT_TESTS)
