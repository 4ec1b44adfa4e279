rtl/pm/glc_pm.v
