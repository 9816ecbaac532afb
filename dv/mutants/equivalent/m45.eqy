# ready_d is one bit wide, so reversing its bits gives the same value.
# Gold is the design, gate has the mutant applied, both as run.py lays them out.
[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/mfh_pkg.sv gold/rtl/mfh_playout.sv --top mfh_playout
prep -top mfh_playout

[gate]
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/mfh_pkg.sv gate/rtl/mfh_playout.sv --top mfh_playout
prep -top mfh_playout

[strategy sat]
use sat
depth 2
