# Sequential equivalence of the match engine (gate) against its reference
# (gold), by name. Every net of the same name in both becomes an $equiv
# cell, the outputs among them, and all of them must be proven.
read_slang -D MCQ_NUM_PORTS=4 -f engines.f --top ref_match_engine_syn --top mcq_match_engine_syn
proc
opt_clean
memory -nomap
memory_map
opt -fast
async2sync
rename ref_match_engine_syn gold
rename mcq_match_engine_syn gate
equiv_make gold gate equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
