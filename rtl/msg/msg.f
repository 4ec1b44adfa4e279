rtl/msg/glc_msg_credit.v
rtl/msg/glc_msg_stage.v
rtl/msg/glc_msg_inj.v
rtl/msg/glc_msg_ej_lane.v
rtl/msg/glc_msg_ej_chan.v
rtl/msg/glc_msg.v
