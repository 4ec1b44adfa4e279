rtl/rt/glc_rt_pick.v
rtl/rt/glc_rt_group_pick.v
rtl/rt/glc_rt_skid.v
rtl/rt/glc_rt_retry.v
rtl/rt/glc_rt_timeout.v
rtl/rt/glc_rt_linebuf.v
rtl/rt/glc_rt_table.v
rtl/rt/glc_rt_alloc.v
rtl/rt/glc_rt_home_in.v
rtl/rt/glc_rt_sock_out.v
rtl/rt/glc_rt_ack_out.v
rtl/rt/glc_rt_deliver.v
rtl/rt/glc_rt_snoop.v
rtl/rt/glc_rt_dat_out.v
rtl/rt/glc_rt_push.v
rtl/rt/glc_rt_errlog.v
rtl/rt/glc_rt.v
