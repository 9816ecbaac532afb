# Every field of pkt_o is assigned after its default, so the default never
# reaches the output. The mutant's line drives pkt_o alone, so both sides keep
# only pkt_o as an output and the logic that feeds it.
# Gold is the design, gate has the mutant applied, both as run.py lays them out.
[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/mfh_pkg.sv gold/rtl/mfh_ul_sort.sv gold/rtl/mfh_ul_edf.sv gold/rtl/mfh_ul_sched.sv --top mfh_ul_sched
prep -flatten -top mfh_ul_sched
delete -port mfh_ul_sched/o:* mfh_ul_sched/o:pkt_o %d
opt_clean

[gate]
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/mfh_pkg.sv gate/rtl/mfh_ul_sort.sv gate/rtl/mfh_ul_edf.sv gate/rtl/mfh_ul_sched.sv --top mfh_ul_sched
prep -flatten -top mfh_ul_sched
delete -port mfh_ul_sched/o:* mfh_ul_sched/o:pkt_o %d
opt_clean

[strategy sat]
use sat
depth 2
