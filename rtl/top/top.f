rtl/top/glc_top.v
