[options]
mode prove
timeout 600

[engines]
abc pdr

[script]
read_slang -DFORMAL vb_pkg.sv vb_up_cycles.sv vb_sched_pick.sv vb_sched_credit.sv vb_sched_count.sv vb_sched_request.sv vb_sched_select.sv vb_sched.sv vb_sched_fv.sv --top vb_sched_fv -G NUM_QUEUES=3 -G PIN_RETRY_CYCLES=6 -G ROUND_HOLD_CYCLES=3 -G LEN_MIN=256
prep -top vb_sched_fv
chformal -assert -remove c:a_share_bound
# read_slang makes every assertion a $check cell
chformal -assert2assume t:$check c:a_service_* %d

[files]
rtl/common/vb_pkg.sv
rtl/common/vb_up_cycles.sv
rtl/sched/vb_sched_pick.sv
rtl/sched/vb_sched_credit.sv
rtl/sched/vb_sched_count.sv
rtl/sched/vb_sched_request.sv
rtl/sched/vb_sched_select.sv
rtl/sched/vb_sched.sv
dv/formal/sched/vb_sched_fv.sv
