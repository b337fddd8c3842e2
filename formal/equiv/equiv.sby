[tasks]
bmc

[options]
bmc: mode bmc
bmc: depth 11

[engines]
smtbmc bitwuzla

[script]
read_slang -D MCQ_NUM_PORTS=4 -f miter.f --top mcq_match_equiv
prep -top mcq_match_equiv

[files]
miter.f
