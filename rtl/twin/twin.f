rtl/twin/atq_twin_encode.v
rtl/twin/atq_twin_record.v
rtl/twin/atq_twin_events.v
rtl/twin/atq_twin_ingress.v
rtl/twin/atq_twin_lookup.v
rtl/twin/atq_twin.v
