[gold]
read_slang -D SYNTHESIS --best-effort-hierarchy --dir-prefix gold/ gold/rtl/pkg/cup_pkg.sv gold/rtl/fft/cup_fft_twiddle_pkg.sv gold/rtl/profile/cup_profile_taper_pkg.sv gold/rtl/profile/cup_profile_pkg.sv gold/rtl/profile/cup_profile_centroid.sv gold/rtl/profile/cup_profile_eval.sv --top cup_profile_eval
prep -top cup_profile_eval

[gate]
read_slang -D SYNTHESIS --best-effort-hierarchy --dir-prefix gate/ gate/rtl/pkg/cup_pkg.sv gate/rtl/fft/cup_fft_twiddle_pkg.sv gate/rtl/profile/cup_profile_taper_pkg.sv gate/rtl/profile/cup_profile_pkg.sv gate/rtl/profile/cup_profile_centroid.sv gate/rtl/profile/cup_profile_eval.sv --top cup_profile_eval
prep -top cup_profile_eval

[strategy sat]
use sat
depth 2
