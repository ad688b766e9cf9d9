dh_pkg.sv
-F common/common.f
-F ram/ram.f
-F ctx/ctx.f
-F sched/sched.f
-F gate/gate.f
-F decim/decim.f
-F agc/agc.f
-F interp/interp.f
-F derot/derot.f
-F mf/mf.f
-F eq/eq.f
-F demap/demap.f
-F fsync/fsync.f
-F deint/deint.f
-F pktbuf/pktbuf.f
-F rs/rs.f
-F out/out.f
-F meas/meas.f
-F ctrl/ctrl.f
dh_demod.sv
