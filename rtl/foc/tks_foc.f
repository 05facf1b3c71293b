// tks_foc file list, package first
+incdir+rtl/common
rtl/foc/tks_foc_pkg.sv
rtl/common/tks_sync2.sv
rtl/common/tks_rst_sync.sv
rtl/common/tks_safe_and.sv
rtl/foc/tks_foc_rotate.sv
rtl/foc/tks_foc_sense.sv
rtl/foc/tks_foc_mul.sv
rtl/foc/tks_foc_isqrt.sv
rtl/foc/tks_foc_pi.sv
rtl/foc/tks_foc_loop.sv
rtl/foc/tks_foc_modulator.sv
rtl/foc/tks_foc_pwm.sv
rtl/foc/tks_foc_deadband.sv
rtl/foc/tks_foc_trip.sv
rtl/foc/tks_foc_regs.sv
rtl/foc/tks_foc.sv
