# format_bad is one bit wide, so reversing its bits gives the same value.
# Gold is the design, gate has the mutant applied, both as run.py lays them out.
[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/mfh_pkg.sv gold/rtl/mfh_ingress.sv --top mfh_ingress
prep -top mfh_ingress

[gate]
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/mfh_pkg.sv gate/rtl/mfh_ingress.sv --top mfh_ingress
prep -top mfh_ingress

# Each multi-bit net is proved in one partition rather than one partition a bit,
# most of which would be bits of the 512-bit data. The same nets are compared, with
# fewer cut points.
[collect *]
join *

# The sat strategy at depth 2 passed this module with the input of
# check_format_bad_q inverted, a register without reset. The sby strategy fails
# on that fault, so it is used here.
[strategy sby]
use sby
depth 2
engine smtbmc yices
