+incdir+rtl/pkg
rtl/pkg/elb_pkg.sv
-f rtl/common/common.f
-f rtl/arb/arb.f
-f rtl/port/port.f
-f rtl/txn/txn.f
-f rtl/bank/bank.f
-f rtl/cmd/cmd.f
-f rtl/dfi/dfi.f
-f rtl/dbuf/dbuf.f
-f rtl/ecc/ecc.f
-f rtl/regs/regs.f
-f rtl/init/init.f
-f rtl/refresh/refresh.f
-f rtl/power/power.f
-f rtl/safety/safety.f
-f rtl/rhm/rhm.f
rtl/top/elb_ddrc.sv
