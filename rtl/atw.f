rtl/atw_ptp.v
rtl/atw_port.v
