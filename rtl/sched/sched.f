rtl/sched/vb_sched_pick.sv
rtl/sched/vb_sched_credit.sv
rtl/sched/vb_sched_count.sv
rtl/sched/vb_sched_bind.sv
rtl/sched/vb_sched_request.sv
rtl/sched/vb_sched_select.sv
rtl/sched/vb_sched.sv
