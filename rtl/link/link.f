rtl/link/glc_link_rx.v
rtl/link/glc_link.v
