rtl/pmon/atq_pmon_link.v
rtl/pmon/atq_pmon.v
