[tasks]
late_cover cover
step_p4 step
step_p8 step
step_p16 step

[options]
cover: mode cover
cover: depth 30
step: mode prove
step: depth 1

[engines]
cover: smtbmc yices
step: smtbmc bitwuzla

[script]
~step: read_slang -D MCQ_NUM_PORTS=4 -f equiv.f --top mcq_match_equiv
~step: prep -top mcq_match_equiv
step_p4: read_slang -D MCQ_NUM_PORTS=4 -f step.f --top mcq_match_step_equiv
step_p8: read_slang -D MCQ_NUM_PORTS=8 -f step.f --top mcq_match_step_equiv
step_p16: read_slang -D MCQ_NUM_PORTS=16 -f step.f --top mcq_match_step_equiv
step: prep -top mcq_match_step_equiv

[files]
equiv.f
step.f
../../rtl/pkg/mcq_pkg.sv
../../rtl/if/mcq_cfg_if.sv
../../rtl/if/mcq_snapshot_if.sv
../../rtl/if/mcq_mcast_if.sv
../../rtl/if/mcq_issue_if.sv
../../rtl/common/mcq_rr_pick.sv
../../rtl/sched/mcq_match_arbiter.sv
../../rtl/sched/mcq_match_iter.sv
../../rtl/sched/mcq_match_complete.sv
../../rtl/sched/mcq_match_claims.sv
../../rtl/sched/mcq_match_late.sv
../../rtl/sched/mcq_match_store.sv
../../rtl/sched/mcq_match_state.sv
../../rtl/sched/mcq_match_issue.sv
../../rtl/sched/mcq_match_starter_draw.sv
../../rtl/sched/mcq_match_starter_accept.sv
../../rtl/sched/mcq_match_starter.sv
../../rtl/sched/mcq_match_engine.sv
ref/mcq_ref_match_arbiter.sv
ref/mcq_ref_match_iter.sv
ref/mcq_ref_match_complete.sv
ref/mcq_ref_match_claims.sv
ref/mcq_ref_match_late.sv
ref/mcq_ref_match_store.sv
ref/mcq_ref_match_state.sv
ref/mcq_ref_match_issue.sv
ref/mcq_ref_match_starter_draw.sv
ref/mcq_ref_match_starter_accept.sv
ref/mcq_ref_match_starter.sv
ref/mcq_ref_match_engine.sv
mcq_match_equiv.sv
mcq_match_step_equiv.sv
