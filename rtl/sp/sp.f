rtl/sp/glc_sp_skid.v
rtl/sp/glc_sp_stage.v
rtl/sp/glc_sp_inbound.v
rtl/sp/glc_sp_lane.v
rtl/sp/glc_sp_outbound.v
rtl/sp/glc_sp.v
