[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 32

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I. mfh_pkg.sv mfh_rotator.sv mfh_ctb_addr.sv mfh_sram_sp.sv mfh_ctb_ring.sv mfh_ctb_rdbuf.sv mfh_ctb.sv ctb_track_checker.sv ctb_dl_noloss.sv --top ctb_dl_noloss
prep -top ctb_dl_noloss
memory_map
opt -fast

[files]
../../rtl/mfh_assert.svh
../../rtl/mfh_pkg.sv
../../rtl/mfh_rotator.sv
../../rtl/mfh_ctb_addr.sv
../../rtl/mfh_sram_sp.sv
../../rtl/mfh_ctb_ring.sv
../../rtl/mfh_ctb_rdbuf.sv
../../rtl/mfh_ctb.sv
../../dv/ctb/ctb_track_checker.sv
ctb_dl_noloss.sv
