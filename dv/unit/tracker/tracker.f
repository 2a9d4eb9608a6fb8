+incdir+rtl/include
+incdir+dv/unit/tracker
-y rtl/addr_map
-y rtl/atomic_io
-y rtl/bie
-y rtl/common
-y rtl/databuf
-y rtl/egress
-y rtl/ingress
-y rtl/mem
-y rtl/pf
-y rtl/probe
-y rtl/ras
-y rtl/reconfig
-y rtl/regs
-y rtl/top
-y rtl/tracker
+libext+.v
rtl/tracker/vhn_tracker.v
dv/unit/tracker/tb_tracker.sv
