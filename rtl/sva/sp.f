rtl/sva/sp_inbound_sva.sv
rtl/sva/sp_outbound_sva.sv
