[gold]
read_slang -D SYNTHESIS --dir-prefix gold/ gold/rtl/common/cup_norm.sv --top cup_norm
prep -top cup_norm

[gate]
read_slang -D SYNTHESIS --dir-prefix gate/ gate/rtl/common/cup_norm.sv --top cup_norm
prep -top cup_norm

[strategy sat]
use sat
depth 2
