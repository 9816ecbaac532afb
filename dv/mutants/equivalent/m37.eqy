# Every field of pkt_o is assigned after its default, so the default never
# reaches the output. The sorter and the two pick pipelines are the same text on
# both sides, so they are kept as boxes and only the scheduler's own logic is
# compared. Gold is the design, gate has the mutant applied, both as run.py lays
# them out.
[gold]
read_slang --keep-hierarchy -D SYNTHESIS -I gold/rtl gold/rtl/mfh_pkg.sv gold/rtl/mfh_ul_sort.sv gold/rtl/mfh_ul_edf.sv gold/rtl/mfh_ul_sched.sv --top mfh_ul_sched
blackbox mfh_ul_sort* mfh_ul_edf*
prep -top mfh_ul_sched

[gate]
read_slang --keep-hierarchy -D SYNTHESIS -I gate/rtl gate/rtl/mfh_pkg.sv gate/rtl/mfh_ul_sort.sv gate/rtl/mfh_ul_edf.sv gate/rtl/mfh_ul_sched.sv --top mfh_ul_sched
blackbox mfh_ul_sort* mfh_ul_edf*
prep -top mfh_ul_sched

[strategy sat]
use sat
depth 2
