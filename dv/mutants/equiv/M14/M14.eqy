[gold]
read_verilog -Igold gold/ipr_admission.v gold/ipr_adm_timing.v gold/ipr_adm_bound.v
prep -top ipr_admission

[gate]
read_verilog -Igate gate/ipr_admission.v gate/ipr_adm_timing.v gate/ipr_adm_bound.v
prep -top ipr_admission

# the two slot bases must stay tied to the beat count, which they are not as cut points
[match ipr_admission]
gold-nomatch root_base
gold-nomatch pre_base

[strategy sat]
use sat
depth 5
