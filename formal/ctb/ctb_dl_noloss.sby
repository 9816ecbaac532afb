[tasks]
bmc

[options]
mode bmc
depth 24

[engines]
abc bmc3

[script]
read_slang -DFORMAL -I. mfh_pkg.sv mfh_rotator.sv mfh_ctb_addr.sv mfh_sram_sp.sv mfh_ctb_ring.sv mfh_ctb_rdbuf.sv mfh_ctb.sv ctb_dl_noloss.sv --top ctb_dl_noloss
prep -top ctb_dl_noloss

[files]
../../rtl/mfh_assert.svh
../../rtl/mfh_pkg.sv
../../rtl/mfh_rotator.sv
../../rtl/mfh_ctb_addr.sv
../../rtl/mfh_sram_sp.sv
../../rtl/mfh_ctb_ring.sv
../../rtl/mfh_ctb_rdbuf.sv
../../rtl/mfh_ctb.sv
ctb_dl_noloss.sv
