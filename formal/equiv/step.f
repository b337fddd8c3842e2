mcq_pkg.sv
mcq_rr_pick.sv
mcq_match_late.sv
mcq_match_issue.sv
mcq_ref_match_late.sv
mcq_ref_match_issue.sv
mcq_match_step_equiv.sv
