rtl/mfh_pkg.sv
rtl/mfh_rst_sync.sv
rtl/mfh_sram_sp.sv
rtl/mfh_rotator.sv
rtl/mfh_ctb_addr.sv
rtl/mfh_ctb_ring.sv
rtl/mfh_ctb_rdbuf.sv
rtl/mfh_ctb.sv
rtl/mfh_tb_div.sv
rtl/mfh_tb_gen.sv
rtl/mfh_tb_track.sv
rtl/mfh_timebase.sv
rtl/mfh_counters.sv
rtl/mfh_cfg_check.sv
rtl/mfh_regs.sv
rtl/mfh_sect_table.sv
rtl/mfh_ingress.sv
rtl/mfh_playout.sv
rtl/mfh_ul_intake.sv
rtl/mfh_ul_ctx.sv
rtl/mfh_ul_sort.sv
rtl/mfh_ul_edf.sv
rtl/mfh_ul_sched.sv
rtl/mfh_pacer.sv
rtl/mfh_egress.sv
rtl/mfh_top.sv
