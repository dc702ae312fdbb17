+incdir+../../../rtl
+incdir+.
../../../rtl/sgi_pkg.sv
../../../rtl/sgi_sched_time.sv
../../../rtl/sgi_sched.sv
tb_sgi_sched.sv
tb_sgi_sched_period.sv
