dv/wq_fetch/vtr_wq_fetch_chk.sv
dv/wq_fetch/vtr_wq_recv_chk.sv
dv/wq_fetch/vtr_wq_rfetch_chk.sv
dv/wq_fetch/vtr_wq_rcache_chk.sv
dv/wq_fetch/vtr_wq_take_chk.sv
dv/wq_fetch/vtr_wq_fetch_bind.sv
dv/wq_fetch/vtr_wq_doorbell_chk.sv
dv/wq_fetch/vtr_wq_wake_chk.sv
dv/wq_fetch/vtr_wq_queues_bind.sv
