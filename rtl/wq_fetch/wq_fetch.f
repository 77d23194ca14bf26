rtl/wq_fetch/vtr_wq_map.v
rtl/wq_fetch/vtr_wq_rcache.v
rtl/wq_fetch/vtr_wq_recv.v
rtl/wq_fetch/vtr_wq_rfetch.v
rtl/wq_fetch/vtr_wq_wake.v
rtl/wq_fetch/vtr_wq_doorbell.v
rtl/wq_fetch/vtr_wq_rwork.v
rtl/wq_fetch/vtr_wq_query.v
rtl/wq_fetch/vtr_wq_take.v
rtl/wq_fetch/vtr_wq_fetch.v
