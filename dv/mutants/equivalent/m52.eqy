# Each node of the deadline max tree passes on the larger of its two inputs.
# When they are equal either one is that value, so taking the left one on a
# tie as well changes nothing. The intake and the RAM wrapper are unchanged
# and read as black boxes on both sides. FORMAL keeps the wrapper off the
# RAM macro, whose cell no Verilog here defines.
# Gold is the design, gate has the mutant applied, both as run.py lays them out.
[gold]
read_slang -D SYNTHESIS -D FORMAL -I gold/rtl gold/rtl/mfh_pkg.sv gold/rtl/mfh_sram_sp.sv gold/rtl/mfh_ul_intake.sv gold/rtl/mfh_ul_ctx.sv --top mfh_ul_ctx --blackboxed-module mfh_ul_intake --blackboxed-module mfh_sram_sp
prep -top mfh_ul_ctx

[gate]
read_slang -D SYNTHESIS -D FORMAL -I gate/rtl gate/rtl/mfh_pkg.sv gate/rtl/mfh_sram_sp.sv gate/rtl/mfh_ul_intake.sv gate/rtl/mfh_ul_ctx.sv --top mfh_ul_ctx --blackboxed-module mfh_ul_intake --blackboxed-module mfh_sram_sp
prep -top mfh_ul_ctx

# One partition a net rather than a bit, as in m50.eqy
[collect *]
join *

# The sat strategy at depth 2 passed this module with the input of tree_q, a
# register without reset, inverted. The sby strategy fails on that fault.
[strategy sby]
use sby
depth 2
engine smtbmc yices
