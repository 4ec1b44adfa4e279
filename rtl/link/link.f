rtl/link/glc_link_rx.v
rtl/link/glc_link.v
rtl/link/glc_link_stby.v
