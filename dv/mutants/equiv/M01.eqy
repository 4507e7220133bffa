[gold]
read_slang -D SYNTHESIS --best-effort-hierarchy --dir-prefix gold/ gold/rtl/pkg/cup_pkg.sv gold/rtl/common/cup_sync.sv gold/rtl/common/cup_mul_split.sv -f gold/rtl/timebase/cup_timebase.f --top cup_timebase
blackbox cup_timebase_mul
prep -top cup_timebase

[gate]
read_slang -D SYNTHESIS --best-effort-hierarchy --dir-prefix gate/ gate/rtl/pkg/cup_pkg.sv gate/rtl/common/cup_sync.sv gate/rtl/common/cup_mul_split.sv -f gate/rtl/timebase/cup_timebase.f --top cup_timebase
blackbox cup_timebase_mul
prep -top cup_timebase

[match *]
gold-nomatch ev_load_r
gate-nomatch ev_load_r
gold-nomatch act_ref
gate-nomatch act_ref
gold-nomatch act_pi
gate-nomatch act_pi
gold-nomatch act_advance
gate-nomatch act_advance
gold-nomatch act_follow
gate-nomatch act_follow
gold-nomatch is_good
gate-nomatch is_good
gold-nomatch is_outlier
gate-nomatch is_outlier
gold-nomatch good_count_nxt
gate-nomatch good_count_nxt
gold-nomatch holdover_nxt
gate-nomatch holdover_nxt
gold-nomatch missing_nxt
gate-nomatch missing_nxt
gold-nomatch outlier_add
gate-nomatch outlier_add

[partition *]
amend step_r

[strategy sat]
use sat
depth 12
