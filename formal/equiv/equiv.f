mcq_pkg.sv
mcq_cfg_if.sv
mcq_snapshot_if.sv
mcq_mcast_if.sv
mcq_issue_if.sv
mcq_rr_pick.sv
mcq_match_arbiter.sv
mcq_match_iter.sv
mcq_match_complete.sv
mcq_match_claims.sv
mcq_match_late.sv
mcq_match_store.sv
mcq_match_state.sv
mcq_match_issue.sv
mcq_match_starter_draw.sv
mcq_match_starter_accept.sv
mcq_match_starter.sv
mcq_match_engine.sv
mcq_ref_match_arbiter.sv
mcq_ref_match_iter.sv
mcq_ref_match_complete.sv
mcq_ref_match_claims.sv
mcq_ref_match_late.sv
mcq_ref_match_store.sv
mcq_ref_match_state.sv
mcq_ref_match_issue.sv
mcq_ref_match_starter_draw.sv
mcq_ref_match_starter_accept.sv
mcq_ref_match_starter.sv
mcq_ref_match_engine.sv
mcq_match_equiv.sv
