+incdir+rtl
-f rtl/common/common.f
-f rtl/link/link.f
-f rtl/rtr/rtr.f
-f rtl/msg/msg.f
-f rtl/sp/sp.f
-f rtl/rt/rt.f
-f rtl/ht/ht.f
-f rtl/dir/dir.f
-f rtl/push/push.f
-f rtl/regs/regs.f
-f rtl/pm/pm.f
-f rtl/top/top.f
