[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 1
cover: mode cover
cover: depth 16
cover: vcd off

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I. mfh_pkg.sv mfh_egress.sv egress_seq.sv --top egress_seq
prep -top egress_seq
memory_map
opt -fast
splitcells
splitnets
opt_clean -purge

[files]
../../rtl/mfh_assert.svh
../../rtl/mfh_pkg.sv
../../rtl/mfh_egress.sv
egress_seq.sv
