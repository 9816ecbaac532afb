[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 14
cover: mode cover
cover: depth 30

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I. mfh_pkg.sv mfh_playout.sv playout_checker.sv playout_bound.sv --top playout_bound
prep -top playout_bound

[files]
../../rtl/mfh_assert.svh
../../rtl/mfh_pkg.sv
../../rtl/mfh_playout.sv
playout_checker.sv
playout_bound.sv
