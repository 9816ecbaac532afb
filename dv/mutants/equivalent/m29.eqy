# The default of mul_a is never loaded: mul_a_q takes mul_a only when
# mul_start is set, and every state that sets mul_start also assigns mul_a.
# Gold is the design, gate has the mutant applied, both as run.py lays them out.
[gold]
read_slang -D SYNTHESIS -I gold/rtl gold/rtl/mfh_pkg.sv gold/rtl/mfh_cfg_check.sv --top mfh_cfg_check
prep -top mfh_cfg_check

[gate]
read_slang -D SYNTHESIS -I gate/rtl gate/rtl/mfh_pkg.sv gate/rtl/mfh_cfg_check.sv --top mfh_cfg_check
prep -top mfh_cfg_check

# The mutated net differs, and mul_start must stay tied to the state that
# drives both, so neither is a match point
[match *]
gold-nomatch mul_a
gate-nomatch mul_a
gold-nomatch mul_start
gate-nomatch mul_start

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
