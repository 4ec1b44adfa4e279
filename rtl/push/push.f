rtl/push/glc_push_count.v
rtl/push/glc_push_adapt.v
rtl/push/glc_push.v
