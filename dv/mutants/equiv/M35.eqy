[gold]
read_slang -D SYNTHESIS --dir-prefix gold/ gold/rtl/pkg/cup_pkg.sv -f gold/rtl/common/cup_common.f -f gold/rtl/loops/cup_loops.f --top cup_loops
prep -top cup_loops

[gate]
read_slang -D SYNTHESIS --dir-prefix gate/ gate/rtl/pkg/cup_pkg.sv -f gate/rtl/common/cup_common.f -f gate/rtl/loops/cup_loops.f --top cup_loops
prep -top cup_loops

[match *]
gold-nomatch job_acq_r
gate-nomatch job_acq_r
gold-nomatch stage_r
gate-nomatch stage_r
gold-nomatch commit
gate-nomatch commit
gold-nomatch u_add_*
gate-nomatch u_add_*
gold-nomatch rate_sum
gate-nomatch rate_sum
gold-nomatch freq_sum
gate-nomatch freq_sum
gold-nomatch speed_sum
gate-nomatch speed_sum
gold-nomatch delay_sum
gate-nomatch delay_sum
gold-nomatch freq_total
gate-nomatch freq_total
gold-nomatch speed_step
gate-nomatch speed_step
gold-nomatch delay_total
gate-nomatch delay_total
gold-nomatch fcw_total
gate-nomatch fcw_total

[strategy sat]
use sat
depth 12
