rtl/mfh_pkg.sv
rtl/mfh_ts_pkg.sv
rtl/mfh_rst_sync.sv
rtl/mfh_bit_sync.sv
rtl/mfh_counters.sv
rtl/mfh_ts_phc.sv
rtl/mfh_ts_interp.sv
rtl/mfh_ts_rx.sv
rtl/mfh_ts_tx.sv
rtl/mfh_ts_proto.sv
rtl/mfh_ts_servo_pkg.sv
rtl/mfh_ts_servo_mul.sv
rtl/mfh_ts_servo.sv
rtl/mfh_ts_regs.sv
rtl/mfh_ts_top.sv
