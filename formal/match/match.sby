[tasks]
tied_pdr tied pdr
free_pdr free pdr
tied_bmc tied bmc
free_bmc free bmc
free_cover free cover

[options]
pdr: mode prove
bmc: mode bmc
bmc: depth 22
cover: mode cover
cover: depth 24

[engines]
pdr: abc pdr
bmc: smtbmc yices
cover: smtbmc yices

[script]
tied: read_slang -D MCQ_NUM_PORTS=4 -D MCQ_FORMAL_NO_MCAST -f match.f --top mcq_match_formal
free: read_slang -D MCQ_NUM_PORTS=4 -f match.f --top mcq_match_formal
prep -top mcq_match_formal

[files]
match.f
../../rtl/pkg/mcq_pkg.sv
../../rtl/if/mcq_cfg_if.sv
../../rtl/if/mcq_snapshot_if.sv
../../rtl/if/mcq_mcast_if.sv
../../rtl/if/mcq_issue_if.sv
../../rtl/common/mcq_rr_pick.sv
../../rtl/sched/mcq_match_arbiter.sv
../../rtl/sched/mcq_match_iter.sv
../../rtl/sched/mcq_match_complete.sv
../../rtl/sched/mcq_match_store.sv
../../rtl/sched/mcq_match_state.sv
../../rtl/sched/mcq_match_issue.sv
../../rtl/sched/mcq_match_engine.sv
mcq_match_formal.sv
