[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 45
cover: mode cover
cover: depth 45

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I. mfh_pkg.sv mfh_playout.sv playout_bound.sv --top playout_bound
prep -top playout_bound

[files]
../../rtl/mfh_assert.svh
../../rtl/mfh_pkg.sv
../../rtl/mfh_playout.sv
playout_bound.sv
