# out_user_q[0] is one bit, so reversing its bits gives the same value.
# Gold is the design, gate has the mutant applied, both as run.py lays them out.
[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/mfh_pkg.sv gold/rtl/mfh_egress.sv --top mfh_egress
prep -top mfh_egress

[gate]
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/mfh_pkg.sv gate/rtl/mfh_egress.sv --top mfh_egress
prep -top mfh_egress

# Each multi-bit net is proved in one partition rather than one partition a bit,
# most of which would be bits of the 512-bit data. The same nets are compared, with
# fewer cut points.
[collect *]
join *

# The sby strategy is used as in m50.eqy, because the sat strategy at depth 2
# passed the ingress with the input of a register without reset inverted.
[strategy sby]
use sby
depth 2
engine smtbmc yices
