[gold]
read_slang -D SYNTHESIS --best-effort-hierarchy --dir-prefix gold/ gold/rtl/pkg/cup_pkg.sv gold/rtl/macros/fakeram7_2048x39.sv gold/rtl/macros/fakeram7_256x32.sv gold/rtl/common/cup_ram_sp.sv -f gold/rtl/common/cup_common.f -f gold/rtl/acq/cup_acq.f --top cup_acq
blackbox cup_ram_sp* cup_acq_* cup_sincos*
prep -top cup_acq

[gate]
read_slang -D SYNTHESIS --best-effort-hierarchy --dir-prefix gate/ gate/rtl/pkg/cup_pkg.sv gate/rtl/macros/fakeram7_2048x39.sv gate/rtl/macros/fakeram7_256x32.sv gate/rtl/common/cup_ram_sp.sv -f gate/rtl/common/cup_common.f -f gate/rtl/acq/cup_acq.f --top cup_acq
blackbox cup_ram_sp* cup_acq_* cup_sincos*
prep -top cup_acq

[strategy sat]
use sat
depth 5
