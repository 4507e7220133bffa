rtl/profile/cup_profile_taper_pkg.sv
rtl/profile/cup_profile_pkg.sv
rtl/profile/cup_profile_smul.sv
rtl/profile/cup_profile_in.sv
rtl/profile/cup_profile_fft.sv
rtl/profile/cup_profile_power.sv
rtl/profile/cup_profile_corr.sv
rtl/profile/cup_profile_centroid.sv
rtl/profile/cup_profile_eval.sv
rtl/profile/cup_profile_arrival.sv
rtl/profile/cup_profile.sv
