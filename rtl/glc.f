+incdir+rtl
-f rtl/top/top.f
