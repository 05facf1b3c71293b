// Common primitives of every block
+incdir+rtl/common
rtl/common/tks_rst_sync.sv
rtl/common/tks_sync2.sv
